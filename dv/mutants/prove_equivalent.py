#!/usr/bin/env python3
"""Prove mutants of the table equivalent to the RTL, one submodule at a time.

Each mutant named in equivalent.txt is applied to a private copy of rtl/, and
the module named there (the one that holds the mutated line, or a parent when
the equivalence rests on how the parent drives it) is compared with the same
module of the unmodified RTL. Three methods are used:

  miter  a miter of both copies from a common reset in which every flop of the
         mutated copy is merged with its twin of the same name, apart from the
         flops listed as differing, proved by k-induction with SymbiYosys, under
         assumptions on the inputs that the parent is proved to guarantee
  reset  a miter of both copies from a common reset, proved for every input
         sequence with SymbiYosys and the abc pdr engine (unbounded)
  equiv  the equiv_make, equiv_struct and equiv_induct passes of Yosys, with
         signals and registers matched by name, for a mutant that leaves every
         register function unchanged

RAM wrappers are cut out in every method. Their inputs become outputs that must
match and their read data an input shared by both copies, so the proof holds
for any RAM contents.

A proof passes only when the tool reports PASS. A failure, an unknown result,
a tool error or the time limit fails the proof.
"""
import argparse
import json
import os
import re
import shutil
import subprocess
import sys
import textwrap
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_mutants import apply, load  # noqa: E402

READ_FLAGS = "-F {rtl}/nsy_top.f --top {module} --keep-hierarchy"
PROOFS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "proofs")


def yosys(script, log, cwd):
    with open(log, "w") as handle:
        proc = subprocess.run(["yosys", "-q", "-l", log, "-p", script], cwd=cwd,
                              stdout=handle, stderr=subprocess.STDOUT)
    return proc.returncode == 0


def escape(name):
    # a cut submodule inside a generate loop gives port names with brackets
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\%s " % name


def miter_wrapper(ports, environment=""):
    if "in_clk" not in ports or "in_rst_n" not in ports:
        return None
    inputs = [name for name, (direction, _) in ports.items() if direction == "input" and name != "power_up"]
    # the inputs keep the port names of the module, so that an environment can name them
    local = {name: name[3:] for name in inputs}
    lines = ["module nsy_prove_top ("]
    lines.append(",\n".join("    input wire [%d:0] %s" % (ports[name][1] - 1, escape(local[name])) for name in inputs))
    lines.append(");")
    outputs = [name for name, (direction, _) in ports.items() if direction == "output"]
    lines.append("  reg start_q = 1'b1;")
    lines += ["  wire [%d:0] %s;" % (ports[name][1] - 1, escape(name)) for name in outputs]
    lines.append("  always @(posedge clk) start_q <= 1'b0;")
    lines.append("  miter u_miter (")
    connections = ["      .%s(%s)" % (escape(name), escape(name)) for name in outputs]
    connections += ["      .\\%s (%s)" % (name, escape(local[name])) for name in inputs]
    if "power_up" in ports:
        connections.append("      .power_up(start_q)")
    lines.append(",\n".join(connections))
    lines.append("  );")
    # both copies leave reset together in the first cycle
    lines.append("  always @* begin")
    lines.append("    if (start_q) assume (!rst_n);")
    lines.append("    assert (!trigger);")
    if "twins_equal" in ports:
        lines.append("    assert (twins_equal);")
    lines.append("  end")
    if environment:
        lines.append(environment.rstrip("\n"))
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


FLOP_TYPES = ("$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce")


def pair_flops(text, differ, watch=()):
    """Pair every flop of the gate copy with its gold twin of the same cell name.

    A twin not named in differ is merged: the gate flop's output is taken from the
    gold flop, and every other input of the two (data, enable, reset and reset value)
    is compared in every clock, on the output twins_equal. By induction over the
    clocks this shows that the two flops hold the same value throughout, and the
    logic behind the merged flops is then shared by both copies. A twin named in
    differ keeps its own state. Without an asynchronous reset it powers up at the
    value of the gold flop, through a multiplexer on the new input power_up,
    because a flop without a reset can power up at any value and the two copies
    must power up alike. The output
    apart_equal is high when every such twin holds the gold value, and each gold
    signal named in watch is given out as watch_<name>, for the helper assertions.
    """
    lines = text.splitlines()
    module_start = lines.index("module \\miter")
    module_end = lines.index("end", module_start)
    cells = {}
    index = module_start
    while index < module_end:
        head = lines[index].split()
        if len(head) == 3 and head[0] == "cell" and head[1] in FLOP_TYPES:
            last = lines.index("  end", index)
            connections = {}
            parameters = {}
            for number in range(index + 1, last):
                words = lines[number].split(None, 2)
                if words[0] == "connect":
                    connections[words[1]] = (number, words[2])
                elif words[0] == "parameter":
                    parameters[words[1]] = words[2]
            cells[head[2]] = (head[1], parameters, connections)
            index = last
        index += 1

    def named(signal):
        base = signal.split()[0].lstrip("{").replace("\\gate.", "")
        return base in differ or base.split(".")[-1] in differ

    wires = ["  wire input %d \\power_up" % (1 + max(
        [0] + [int(words[words.index(direction) + 1]) for words in map(str.split, lines[module_start:module_end])
               for direction in ("input", "output") if words[:1] == ["wire"] and direction in words]))]
    cells_added = []
    checks = []
    apart_checks = []
    apart_names = {}
    merged = apart = alone = 0
    # a flop that memory_map makes out of an array carries a number that differs
    # between the copies, so such names are also compared without their numbers
    def plain(name):
        return re.sub(r"\$\d+", "", name)

    numbered = {}
    for name in cells:
        numbered.setdefault(plain(name), []).append(name)
    for name, (kind, parameters, connections) in cells.items():
        if "\\gate." not in name:
            continue
        twin = cells.get(name.replace("\\gate.", "\\gold."))
        candidates = numbered.get(plain(name.replace("\\gate.", "\\gold.")), [])
        if twin is None and len(candidates) == 1 and len(numbered[plain(name)]) == 1:
            twin = cells[candidates[0]]
        if twin is None or twin[0] != kind or twin[1] != parameters:
            alone += 1
            continue
        line, gate_q = connections["\\Q"]
        gold_q = twin[2]["\\Q"][1]
        width = parameters["\\WIDTH"]
        if named(gate_q):
            # a flop with an asynchronous reset takes its reset value in the first
            # clock, and that value must stay its own
            if kind not in ("$adff", "$adffe", "$aldff", "$aldffe"):
                raw = "\\pair_raw_%d" % (merged + apart)
                wires.append("  wire width %s %s" % (width, raw))
                lines[line] = lines[line].replace("connect \\Q " + gate_q, "connect \\Q " + raw)
                cells_added += ["  cell $mux \\pair_mux_%d" % apart,
                                "    parameter \\WIDTH %s" % width,
                                "    connect \\A %s" % raw,
                                "    connect \\B %s" % gold_q,
                                "    connect \\S \\power_up",
                                "    connect \\Y %s" % gate_q,
                                "  end"]
            check = "\\apart_check_%d" % apart
            wires.append("  wire %s" % check)
            apart_names.setdefault(gate_q.split()[0].lstrip("{").split(".")[-1], []).append(check)
            cells_added += ["  cell $eqx \\apart_eqx_%d" % apart,
                            "    parameter \\A_SIGNED 0",
                            "    parameter \\B_SIGNED 0",
                            "    parameter \\A_WIDTH %s" % width,
                            "    parameter \\B_WIDTH %s" % width,
                            "    parameter \\Y_WIDTH 1",
                            "    connect \\A %s" % gold_q,
                            "    connect \\B %s" % gate_q,
                            "    connect \\Y %s" % check,
                            "  end"]
            apart_checks.append(check)
            apart += 1
            continue
        raw = "\\pair_raw_%d" % (merged + apart)
        wires.append("  wire width %s %s" % (width, raw))
        lines[line] = lines[line].replace("connect \\Q " + gate_q, "connect \\Q " + raw)
        cells_added.append("  connect %s %s" % (gate_q, gold_q))
        for key, (_, signal) in connections.items():
            if key in ("\\Q", "\\CLK"):
                continue
            size = width if key in ("\\D", "\\AD", "\\SRST_VALUE", "\\ARST_VALUE") else "1"
            check = "\\pair_check_%d" % len(checks)
            wires.append("  wire %s" % check)
            cells_added += ["  cell $eqx \\pair_eqx_%d" % len(checks),
                            "    parameter \\A_SIGNED 0",
                            "    parameter \\B_SIGNED 0",
                            "    parameter \\A_WIDTH %s" % size,
                            "    parameter \\B_WIDTH %s" % size,
                            "    parameter \\Y_WIDTH 1",
                            "    connect \\A %s" % twin[2][key][1],
                            "    connect \\B %s" % signal,
                            "    connect \\Y %s" % check,
                            "  end"]
            checks.append(check)
        merged += 1
    port = int(wires[0].split()[2])
    groups = [("twins_equal", checks), ("apart_equal", apart_checks)]
    groups += [("apart_equal_" + name, group) for name, group in sorted(apart_names.items())]
    watched = {output: ("output", 1) for output, _ in groups[1:]}
    for output, group in groups:
        port += 1
        wires.append("  wire output %d \\%s" % (port, output))
        cells_added += ["  cell $reduce_and \\%s_all" % output,
                        "    parameter \\A_SIGNED 0",
                        "    parameter \\A_WIDTH %d" % max(1, len(group)),
                        "    parameter \\Y_WIDTH 1",
                        "    connect \\A %s" % ("{ %s }" % " ".join(group) if group else "1'1"),
                        "    connect \\Y \\%s" % output,
                        "  end"]
    for name in watch:
        declared = [line.split() for line in lines[module_start:module_end] if line.split()[-1:] == ["\\gold." + name]]
        if not declared:
            raise ValueError("no gold signal " + name)
        width = declared[0][declared[0].index("width") + 1] if "width" in declared[0] else "1"
        port += 1
        wires.append("  wire width %s output %d \\watch_%s" % (width, port, name.split(".")[-1]))
        cells_added.append("  connect \\watch_%s \\gold.%s" % (name.split(".")[-1], name))
        watched["watch_" + name.split(".")[-1]] = ("output", int(width))
    lines[module_end:module_end] = cells_added
    lines[module_start + 1:module_start + 1] = wires
    return "\n".join(lines) + "\n", merged, apart, alone, watched


def prove_reset(module, gold, gate, work, timeout, cut_flops=True, environment="", differ=(), depth=0,
                watch=(), cut=(), solver="yices"):
    # Every RAM wrapper and every submodule named in cut is cut out, and so is every
    # flop without a reset unless cut_flops is off. A cut part's inputs become
    # outputs that must agree and its output an input shared by both copies, which
    # holds for any RAM contents and any power-up state of those flops. Kept flops
    # are paired by pair_flops. Undefined constants are set to zero in both copies,
    # as synthesis picks one value for them.
    if cut_flops:
        prepare = ("hierarchy -top {m}; blackbox nsy_ram_*; proc; flatten; expose -evert {m}; "
                   "memory -nomap; memory_map; opt_clean; setundef -zero -undriven; "
                   "expose -evert-dff {m}/t:$dff {m}/t:$dffe; opt_clean")
    else:
        # Only the outputs and the ports of the cut parts are compared here. A read
        # flop folded into a table gets a numbered name without a twin, so read
        # flops are kept out of the memories.
        prepare = ("hierarchy -top {m}; blackbox nsy_ram_*%s; proc; flatten; expose -evert {m}/t:nsy_ram_*%s; "
                   "memory -nomap -nordff; memory_map; opt_clean; setundef -zero -undriven; opt_clean"
                   % ("".join(" %s*" % name for name in cut), "".join(" {m}/t:%s*" % name for name in cut)))
    script = "; ".join([
        "read_slang " + READ_FLAGS.format(rtl=gold, module=module),
        prepare.format(m=module),
        "rename %s gold" % module,
        "design -stash gold_design",
        "read_slang " + READ_FLAGS.format(rtl=gate, module=module),
        prepare.format(m=module),
        "rename %s gate" % module,
        "design -copy-from gold_design -as gold gold",
        "miter -equiv -flatten gold gate miter",
        "hierarchy -top miter",
        "write_rtlil miter.il",
        "write_json miter.json",
    ])
    if not yosys(script, os.path.join(work, "miter.log"), work):
        return "ERROR", "miter.log"
    if not cut_flops:
        with open(os.path.join(work, "miter.il")) as handle:
            text, merged, apart, alone, watched = pair_flops(handle.read(), differ, watch)
        with open(os.path.join(work, "miter.il"), "w") as handle:
            handle.write(text)
        with open(os.path.join(work, "flops.txt"), "w") as handle:
            handle.write("%d flops merged with their gold twin, %d kept apart, %d without a twin\n"
                         % (merged, apart, alone))
    with open(os.path.join(work, "miter.json")) as handle:
        netlist = json.load(handle)
    ports = {name: (port["direction"], len(port["bits"]))
             for name, port in netlist["modules"]["miter"]["ports"].items()}
    if not cut_flops:
        ports["power_up"] = ("input", 1)
        ports["twins_equal"] = ("output", 1)
        ports.update(watched)
    wrapper = miter_wrapper(ports, environment)
    if wrapper is None:
        return "ERROR", "no clk or rst_n port"
    with open(os.path.join(work, "nsy_prove_top.v"), "w") as handle:
        handle.write(wrapper)
    with open(os.path.join(work, "prove.sby"), "w") as handle:
        handle.write(textwrap.dedent("""\
            [options]
            mode prove
            timeout {timeout}
            {depth}

            [engines]
            {engine}

            [script]
            read_rtlil miter.il
            read_verilog -formal nsy_prove_top.v
            prep -top nsy_prove_top
            memory_map

            [files]
            miter.il
            nsy_prove_top.v
            """).format(timeout=timeout, depth="depth %d" % depth if depth else "",
                        engine="smtbmc " + solver if depth else "abc pdr"))
    return run_sby(work)


def run_sby(work):
    out = os.path.join(work, "prove")
    if os.path.exists(out):
        shutil.rmtree(out)
    with open(os.path.join(work, "sby.log"), "w") as handle:
        subprocess.run(["sby", "-f", "prove.sby"], cwd=work, stdout=handle, stderr=subprocess.STDOUT)
    status = os.path.join(out, "status")
    if not os.path.exists(status):
        return "ERROR", "sby.log"
    with open(status) as handle:
        words = handle.read().split()
    return (words[0] if words else "ERROR"), "prove/status"


def prove_miter(module, gold, gate, work, timeout, options):
    # The environment assumes what the parent guarantees to the module's inputs. The
    # guarantee is proved first, on the parent in the mutated copy, because the
    # parent also reads the mutated module's outputs.
    text = ""
    environment = options.get("env", "")
    if environment:
        base = os.path.join(PROOFS, environment)
        with open(base + ".v") as handle:
            text = handle.read()
        # the guarantee may need a proof of each block on the way to the module
        templates = sorted(name for name in os.listdir(PROOFS)
                           if name == environment + ".sby" or re.fullmatch(re.escape(environment) + r"_\d+\.sby", name))
        if not templates:
            return "ERROR", "no guarantee proof for " + environment
        for template in templates:
            folder = os.path.join("guarantee", template[:-len(".sby")])
            verdict, detail = prove_guarantee(os.path.join(PROOFS, template), gate, os.path.join(work, folder), timeout)
            if verdict != "PASS":
                return verdict, os.path.join(folder, detail)
    # a helper holds assertions only, which need no guarantee
    if "helper" in options:
        with open(os.path.join(PROOFS, options["helper"] + ".v")) as handle:
            text += handle.read()
    differ = options["differ"].split(",") if "differ" in options else ()
    watch = options["watch"].split(",") if "watch" in options else ()
    # a submodule that is the same in both copies can be cut out like a RAM wrapper
    cut = options["cut"].split(",") if "cut" in options else ()
    return prove_reset(module, gold, gate, work, timeout, cut_flops=False, environment=text,
                       differ=differ, depth=int(options.get("depth", "0")), watch=watch, cut=cut,
                       solver=options.get("solver", "yices"))


def prove_guarantee(template, rtl_copy, work, timeout):
    os.makedirs(work, exist_ok=True)
    with open(template) as handle:
        text = handle.read()
    text = text.format(rtl=rtl_copy, proofs=PROOFS, timeout=timeout)
    with open(os.path.join(work, "prove.sby"), "w") as handle:
        handle.write(text)
    return run_sby(work)


def prove_equiv(module, gold, gate, work, timeout):
    prepare = "hierarchy -top {m}; blackbox nsy_ram_*; proc; flatten; expose -evert {m}; memory; async2sync; opt_clean"
    script = "; ".join([
        "read_slang " + READ_FLAGS.format(rtl=gold, module=module),
        prepare.format(m=module),
        "rename %s gold" % module,
        "design -stash gold_design",
        "read_slang " + READ_FLAGS.format(rtl=gate, module=module),
        prepare.format(m=module),
        "rename %s gate" % module,
        "design -copy-from gold_design -as gold gold",
        "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        "equiv_struct",
        "equiv_induct",
        "equiv_status -assert",
    ])
    log = os.path.join(work, "equiv.log")
    try:
        with open(log, "w") as handle:
            proc = subprocess.run(["yosys", "-q", "-l", log, "-p", script], cwd=work, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", "equiv.log"
    with open(log, errors="replace") as handle:
        text = handle.read()
    if proc.returncode == 0 and "Equivalence successfully proven!" in text:
        return "PASS", "equiv.log"
    return ("FAIL" if "are unproven" in text else "ERROR"), "equiv.log"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--list", default="dv/mutants/equivalent.txt")
    parser.add_argument("--build", default="build/prove")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = {row["id"]: row for row in load(args.table)}
    proofs = []
    with open(args.list) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                fields = line.split()
                ident, method, module = fields[:3]
                options = dict(field.split("=", 1) for field in fields[3:])
                if not args.ids or ident in args.ids:
                    proofs.append((ident, method, module, options))
    if not proofs:
        print("no proof selected")
        print("0 passed, 1 failed")
        return 1

    passed = failed = 0
    gold = os.path.abspath("rtl")
    for ident, method, module, options in proofs:
        work = os.path.abspath(os.path.join(args.build, ident))
        start = time.time()
        row = rows.get(ident)
        gate = apply(row, work) if row else None
        if gate is None:
            verdict, detail = "ERROR", "mutant not in the table or its line is gone"
        elif method == "reset":
            verdict, detail = prove_reset(module, gold, gate, work, args.timeout)
        elif method == "miter":
            verdict, detail = prove_miter(module, gold, gate, work, args.timeout, options)
        elif method == "equiv":
            verdict, detail = prove_equiv(module, gold, gate, work, args.timeout)
        else:
            verdict, detail = "ERROR", "unknown method " + method
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
        print("%-4s %-6s %-16s %-8s %5.0f s  %s" % (ident, method, module, verdict, time.time() - start,
                                                    os.path.join(work, detail)), flush=True)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
