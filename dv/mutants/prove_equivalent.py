#!/usr/bin/env python3
"""Prove mutants of the table equivalent to the RTL, one submodule at a time.

Each mutant named in equivalent.txt is applied to a private copy of rtl/, and
the module named there (the one that holds the mutated line, or a parent when
the equivalence rests on how the parent drives it) is compared with the same
module of the unmodified RTL. Two methods are used:

  reset  a miter of both copies from a common reset, proved for every input
         sequence with SymbiYosys and the abc pdr engine (unbounded)
  equiv  the equiv_make, equiv_struct and equiv_induct passes of Yosys, with
         signals and registers matched by name, for a mutant that leaves every
         register function unchanged

RAM wrappers are cut out in both methods. Their inputs become outputs that must
match and their read data an input shared by both copies, so the proof holds
for any RAM contents.

A proof passes only when the tool reports PASS. A failure, an unknown result,
a tool error or the time limit fails the proof.
"""
import argparse
import json
import os
import shutil
import subprocess
import sys
import textwrap

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_mutants import apply, load  # noqa: E402

READ_FLAGS = "-F {rtl}/nsy_top.f --top {module} --keep-hierarchy"


def yosys(script, log, cwd):
    with open(log, "w") as handle:
        proc = subprocess.run(["yosys", "-q", "-l", log, "-p", script], cwd=cwd,
                              stdout=handle, stderr=subprocess.STDOUT)
    return proc.returncode == 0


def miter_wrapper(ports):
    if "in_clk" not in ports or "in_rst_n" not in ports:
        return None
    inputs = [name for name, (direction, _) in ports.items() if direction == "input"]
    local = {name: name[3:] if name in ("in_clk", "in_rst_n") else "port_%d" % number
             for number, name in enumerate(inputs)}
    lines = ["module nsy_prove_top ("]
    lines.append(",\n".join("    input wire [%d:0] %s" % (ports[name][1] - 1, local[name]) for name in inputs))
    lines.append(");")
    lines.append("  reg start_q = 1'b1;")
    lines.append("  wire trigger;")
    lines.append("  always @(posedge clk) start_q <= 1'b0;")
    lines.append("  miter u_miter (")
    lines.append("      .trigger(trigger),")
    lines.append(",\n".join("      .\\%s (%s)" % (name, local[name]) for name in inputs))
    lines.append("  );")
    # both copies leave reset together in the first cycle
    lines.append("  always @* begin")
    lines.append("    if (start_q) assume (!rst_n);")
    lines.append("    assert (!trigger);")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def prove_reset(module, gold, gate, work, timeout):
    # Every RAM wrapper and every flop without a reset is cut out. Its inputs become
    # outputs that must agree and its output an input shared by both copies, which
    # holds for any RAM contents and any power-up state of those flops. Undefined
    # constants are set to zero in both copies, as synthesis picks one value for them.
    prepare = ("hierarchy -top {m}; blackbox nsy_ram_*; proc; flatten; expose -evert {m}; "
               "memory -nomap; memory_map; opt_clean; setundef -zero -undriven; "
               "expose -evert-dff {m}/t:$dff {m}/t:$dffe; opt_clean")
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
    with open(os.path.join(work, "miter.json")) as handle:
        netlist = json.load(handle)
    ports = {name: (port["direction"], len(port["bits"]))
             for name, port in netlist["modules"]["miter"]["ports"].items()}
    wrapper = miter_wrapper(ports)
    if wrapper is None:
        return "ERROR", "no clk or rst_n port"
    with open(os.path.join(work, "nsy_prove_top.v"), "w") as handle:
        handle.write(wrapper)
    with open(os.path.join(work, "prove.sby"), "w") as handle:
        handle.write(textwrap.dedent("""\
            [options]
            mode prove
            timeout {timeout}

            [engines]
            abc pdr

            [script]
            read_rtlil miter.il
            read_verilog -formal nsy_prove_top.v
            prep -top nsy_prove_top
            memory_map

            [files]
            miter.il
            nsy_prove_top.v
            """).format(timeout=timeout))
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
                ident, method, module = line.split()[:3]
                if not args.ids or ident in args.ids:
                    proofs.append((ident, method, module))
    if not proofs:
        print("no proof selected")
        print("0 passed, 1 failed")
        return 1

    passed = failed = 0
    gold = os.path.abspath("rtl")
    for ident, method, module in proofs:
        work = os.path.abspath(os.path.join(args.build, ident))
        row = rows.get(ident)
        gate = apply(row, work) if row else None
        if gate is None:
            verdict, detail = "ERROR", "mutant not in the table or its line is gone"
        elif method == "reset":
            verdict, detail = prove_reset(module, gold, gate, work, args.timeout)
        elif method == "equiv":
            verdict, detail = prove_equiv(module, gold, gate, work, args.timeout)
        else:
            verdict, detail = "ERROR", "unknown method " + method
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
        print("%-4s %-6s %-16s %-8s %s" % (ident, method, module, verdict, os.path.join(work, detail)),
              flush=True)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
