#!/usr/bin/env python3
"""Draw the mutant lines once and append them to the mutant table.

Lines are drawn with shuf from the unit RTL, half from control logic and half
from datapath logic, and each drawn line gets one fault from OPERATORS. Lines
of reset branches and lines that name rst_n are drawn like any other. Rows
already in the table are kept, and a later draw only adds rows.
"""
import argparse
import csv
import os
import random
import re
import subprocess
import sys

UNITS = ["ain", "ddc", "pol", "tr", "eq", "cfe", "cpe", "fsy", "llr", "sup", "csr"]

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("add-to-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-to-add", r"(?<=\s)-(?=\s)", "+"),
    ("ashr-to-lshr", r">>>", ">>"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("fill-zero-to-one", r"'0\b", "'1"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|en|enable|count|cnt|flush|lock|full|empty|ptr|last|start|hold|freeze|fade|slip|timeout)\w*|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|/\*|\*|module\b|endmodule|import\b|input\b|output\b|logic\b|localparam\b|parameter\b|typedef\b|end\b|begin\b|else\s*begin\b|`|assert\b|cover\b)")


def added_lines(since, path):
    out = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out.stdout, re.MULTILINE):
        first = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(rtl_dir, units, since=None):
    rows = []
    for unit in units:
        list_path = os.path.join(rtl_dir, "nsy_%s.f" % unit)
        if not os.path.exists(list_path):
            continue
        with open(list_path) as handle:
            files = [line.strip() for line in handle if line.strip() and not line.startswith("-")]
        for name in files:
            path = os.path.join(rtl_dir, name)
            added = added_lines(since, path) if since else None
            with open(path) as src:
                for number, text in enumerate(src, start=1):
                    body = text.rstrip("\n")
                    if added is not None and number not in added:
                        continue
                    if not body.strip() or SKIP.match(body):
                        continue
                    code = body.split("//")[0]
                    if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                        continue
                    kind = "control" if CONTROL.search(code) else "datapath"
                    rows.append((unit, "rtl/" + name, number, kind, body))
    return rows


def tests_of(unit):
    # the unit test, then the model comparison where the unit has one
    tests = ["test-%s" % unit]
    if os.path.isdir(os.path.join("dv", "model", "tests", unit)):
        tests.append("cmp-%s" % unit)
    return tests


def shuf(lines, count, seed):
    source = "%s.seed" % seed
    with open(source, "w") as handle:
        handle.write((seed * 4096)[:65536])
    try:
        out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                             input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    finally:
        os.remove(source)
    return [line for line in out.stdout.split("\n") if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="nisyros")
    parser.add_argument("--units", default=",".join(UNITS), help="comma-separated units to draw from")
    parser.add_argument("--since", help="draw only from lines added or changed since this revision")
    args = parser.parse_args()

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    units = [unit for unit in args.units.split(",") if unit]
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        print("unknown units: %s" % " ".join(unknown), file=sys.stderr)
        return 1
    pool = [row for row in candidate_lines(args.rtl, units, args.since) if (row[1], str(row[2])) not in taken]
    keys = {"%s:%d" % (row[1], row[2]): row for row in pool}
    control = sorted(k for k, row in keys.items() if row[3] == "control")
    datapath = sorted(k for k, row in keys.items() if row[3] == "datapath")
    half = args.count // 2
    drawn = shuf(control, half, args.seed + "-control") + shuf(datapath, args.count - half, args.seed + "-datapath")

    rng = random.Random(args.seed)
    fields = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
    rows = list(existing)
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])
    for key in drawn:
        unit, path, number, kind, body = keys[key]
        code = body.split("//")[0]
        usable = [(name, pattern, repl) for name, pattern, repl in OPERATORS if re.search(pattern, code)]
        name, pattern, repl = rng.choice(usable)
        match = re.search(pattern, code)
        new = body[:match.start()] + repl + body[match.end():]
        rows.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": str(number),
                     "class": kind, "operator": name, "old": body.strip(), "new": new.strip(),
                     "test": " ".join(tests_of(unit))})
        next_id += 1

    with open(args.table, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print("%d rows in %s" % (len(rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
