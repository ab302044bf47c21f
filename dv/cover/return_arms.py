"""Counts of the if arms that return from a function, which Verilator 5.052 leaves at zero.

Such an arm is counted as the calls that reach its if less the counts of the other arms.
"""
import re

TOKEN = re.compile(r'"(?:\\.|[^"\\])*"|//[^\n]*|/\*.*?\*/|\s+|[A-Za-z_][A-Za-z0-9_$]*|\S', re.S)
LOOPS = ("for", "foreach", "while", "repeat")
CASES = ("case", "casez", "casex")


class Unparsed(Exception):
    pass


def tokens(text):
    line = 1
    found = []
    for match in TOKEN.finditer(text):
        word = match.group(0)
        if not (word.isspace() or word.startswith("//") or word.startswith("/*")):
            found.append((word, line))
        line += word.count("\n")
    return found


class Parser:
    def __init__(self, toks):
        self.toks = toks
        self.pos = 0

    def peek(self):
        if self.pos >= len(self.toks):
            raise Unparsed("end of function")
        return self.toks[self.pos][0]

    def take(self):
        word, line = self.toks[self.pos]
        self.pos += 1
        return word, line

    def skip_parens(self):
        if self.peek() != "(":
            raise Unparsed("expected (")
        depth = 0
        while True:
            word, _ = self.take()
            depth += (word == "(") - (word == ")")
            if depth == 0:
                return

    def skip_to_semicolon(self):
        depth = 0
        while True:
            word, _ = self.take()
            depth += (word in "([{") - (word in ")]}")
            if word == ";" and depth == 0:
                return

    def statement(self):
        word = self.peek()
        line = self.toks[self.pos][1]
        if word in ("unique", "unique0", "priority"):
            self.take()
            return self.statement()
        if word == "begin":
            self.take()
            self.label()
            body = []
            while self.peek() != "end":
                body.append(self.statement())
            self.take()
            self.label()
            return ("block", line, body)
        if word == "if":
            self.take()
            self.skip_parens()
            then = self.statement()
            other = None
            if self.pos < len(self.toks) and self.peek() == "else":
                self.take()
                other = self.statement()
            return ("if", line, then, other)
        if word == "return":
            first = self.pos
            self.skip_to_semicolon()
            words = [token for token, _ in self.toks[first:self.pos]]
            return ("return", line, words.count("?"), self.toks[self.pos - 1][1])
        if word in LOOPS:
            self.take()
            self.skip_parens()
            return ("opaque", line, contains_return(self.statement()))
        if word in CASES:
            depth = 0
            returns = False
            while True:
                token, _ = self.take()
                depth += (token in CASES) - (token == "endcase")
                returns = returns or token == "return"
                if depth == 0:
                    return ("opaque", line, returns)
        if word in ("do", "fork", "disable", "break", "continue"):
            raise Unparsed("%s at line %d" % (word, line))
        self.skip_to_semicolon()
        return ("simple", line)

    def label(self):
        if self.pos < len(self.toks) and self.peek() == ":":
            self.take()
            self.take()


def contains_return(stmt):
    kind = stmt[0]
    if kind == "return":
        return True
    if kind == "block":
        return any(contains_return(s) for s in stmt[2])
    if kind == "if":
        return contains_return(stmt[2]) or (stmt[3] is not None and contains_return(stmt[3]))
    if kind == "opaque":
        return stmt[2]
    return False


def always_returns(stmt):
    kind = stmt[0]
    if kind == "return":
        return True
    if kind == "block":
        return any(always_returns(s) for s in stmt[2])
    if kind == "if":
        return stmt[3] is not None and always_returns(stmt[2]) and always_returns(stmt[3])
    return False


def first_return(stmt):
    """The line of a return that opens stmt on a line of its own with one conditional, or None."""
    while stmt[0] == "block" and stmt[2]:
        stmt = stmt[2][0]
    if stmt[0] == "return" and stmt[2] == 1 and stmt[1] == stmt[3]:
        return stmt[1]
    return None


def chain(stmt):
    """The arms of an if and its else-if chain as (line, body), and the final else or None."""
    arms = []
    while True:
        arms.append((stmt[1], stmt[2]))
        other = stmt[3]
        if other is not None and other[0] == "if":
            stmt = other
            continue
        return arms, other


def functions(text):
    """(name, header line, body statements) of every function of a source."""
    toks = tokens(text)
    found = []
    index = 0
    while index < len(toks):
        if toks[index][0] != "function":
            index += 1
            continue
        header = toks[index][1]
        end = index
        while toks[end][0] != "endfunction":
            end += 1
        start = index
        depth = 0
        name = None
        while True:
            word = toks[start][0]
            if word == "(" and depth == 0 and name is None:
                name = toks[start - 1][0]
            depth += (word == "(") - (word == ")")
            start += 1
            if word == ";" and depth == 0:
                break
        parser = Parser(toks[start:end])
        try:
            body = []
            while parser.pos < len(parser.toks):
                body.append(parser.statement())
            found.append((name, header, body))
        except (Unparsed, IndexError) as error:
            found.append((name, header, Unparsed(str(error))))
        index = end + 1
    return found


class Recovery:
    """Recovered counts of the returning arms of one source, from its summed points."""

    def __init__(self, count):
        # count(line, kind) is the summed count of that point, or None where there is none
        self.count = count
        self.arms = []

    def note(self, line, kind, state, value, reach):
        self.arms.append({"line": line, "kind": kind, "state": state, "count": value, "reach": reach})

    def unknown(self, stmt, why):
        # every returning arm inside stmt is left with its own zero
        if stmt[0] == "block":
            for inner in stmt[2]:
                self.unknown(inner, why)
        elif stmt[0] == "if":
            arms, other = chain(stmt)
            for number, (line, body) in enumerate(arms):
                if contains_return(body):
                    self.note(line, "elsif" if number < len(arms) - 1 else "if", why, None, None)
                self.unknown(body, why)
            if other is not None:
                if contains_return(other):
                    self.note(arms[-1][0], "else", why, None, None)
                self.unknown(other, why)

    def block(self, stmts, reach):
        """Walks statements reached reach times, returns the count that leaves them at the end."""
        for stmt in stmts:
            if reach is None:
                self.unknown(stmt, "unknown reach")
                continue
            kind = stmt[0]
            if kind == "return":
                reach = 0
            elif kind == "block":
                reach = self.block(stmt[2], reach)
            elif kind == "opaque" and stmt[2]:
                reach = None
            elif kind == "if":
                reach = self.branch(stmt, reach)
        return reach

    def branch(self, stmt, reach):
        arms, other = chain(stmt)
        last = arms[-1][0]
        parts = []
        for number, (line, body) in enumerate(arms):
            kind = "elsif" if number < len(arms) - 1 else "if"
            value = self.count(line, kind)
            if value is None and kind == "elsif":
                kind, value = "if", self.count(line, "if")
            parts.append((line, kind, body, value))
        parts.append((last, "else", other, self.count(last, "else")))
        if any(value is None for _, _, _, value in parts):
            self.unknown(stmt, "points not found")
            return None

        returning = [number for number, part in enumerate(parts) if part[2] is not None and contains_return(part[2])]
        taken = {}

        # a conditional in the return that opens an arm is counted, so it gives that arm
        for number in list(returning):
            line, kind, body, _ = parts[number]
            opening = first_return(body)
            if opening is None or opening == line:
                continue
            then, other = self.count(opening, "cond_then"), self.count(opening, "cond_else")
            if then is not None and other is not None:
                taken[number] = then + other
                self.note(line, kind, "recovered", taken[number], reach)
                returning.remove(number)
        rest = reach - sum(part[3] for number, part in enumerate(parts) if number not in returning and
                           number not in taken) - sum(taken.values())
        solved = list(taken)
        if rest < 0:
            for number in returning:
                line, kind, body, _ = parts[number]
                self.note(line, kind, "inconsistent", None, reach)
                self.unknown(body, "unknown reach")
            return None
        if len(returning) == 1 or rest == 0:
            for number in returning:
                line, kind, _, _ = parts[number]
                taken[number] = rest if len(returning) == 1 else 0
                self.note(line, kind, "recovered", taken[number], reach)
        else:
            for number in returning:
                line, kind, _, _ = parts[number]
                self.note(line, kind, "group", rest, reach)

        # an arm that always returns lets nothing through, whatever it was taken
        leaving = 0
        for number, (_, _, body, value) in enumerate(parts):
            arm_reach = taken.get(number) if number in returning or number in solved else value
            if body is None:
                leaving += value
            elif always_returns(body):
                self.block([body], arm_reach)
            else:
                through = self.block([body], arm_reach)
                if through is None:
                    return None
                leaving += through
        return leaving

    def function(self, header, body):
        entry = self.count(header, "block")
        if entry is None and body and body[0][0] == "if" and not contains_return(body[0]):
            arms, _ = chain(body[0])
            values = [self.count(line, "elsif" if n < len(arms) - 1 else "if") for n, (line, _) in enumerate(arms)]
            values.append(self.count(arms[-1][0], "else"))
            entry = None if None in values else sum(values)
        self.block(body, entry)


def recover(path, points, skip=()):
    """Arms of the functions of path that return, with their recovered counts.

    points maps (line, kind) to the count summed over instances and builds, and functions
    whose header line lies in one of the (start, end) ranges of skip are left out.
    """
    with open(path) as handle:
        text = handle.read()
    found = []
    for name, header, body in functions(text):
        if any(start <= header <= end for start, end in skip):
            continue
        recovery = Recovery(lambda line, kind: points.get((line, kind)))
        if isinstance(body, Unparsed):
            # its returning arms keep their zero, and the report names the function
            recovery.note(header, "function", "unparsed: %s" % body, None, None)
        elif any(contains_return(stmt) and stmt[0] != "return" for stmt in body):
            recovery.function(header, body)
        for arm in recovery.arms:
            arm["function"] = name
            found.append(arm)
    return found
