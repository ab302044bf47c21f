#!/usr/bin/env python3
import argparse
import re
import sys


def ports(netlist, module):
    text = open(netlist).read()
    start = re.search(r"^module\s+" + re.escape(module) + r"\s*\(", text, re.M)
    if not start:
        raise SystemExit(f"module {module} not found in {netlist}")
    end = text.index("endmodule", start.end())
    found = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\S+?)\s*;",
                             text[start.end():end], re.M):
        width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
        found.append((match.group(1), match.group(4), width))
    if not found:
        raise SystemExit(f"no ports parsed for {module}")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--module", default="nsy_csr")
    args = parser.parse_args()

    lines = []
    connect = []
    checks = []
    zero = []
    for direction, name, width in ports(args.netlist, args.module):
        if name in ("clk", "rst_n"):
            connect.append(f".{name}({name})")
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"{kind} [{width - 1}:0] {name};")
        connect.append(f".{name}({name})")
        if direction == "input":
            zero.append(f"    {name} = '0;")
        else:
            checks.append(f"    if (^{name} === 1'bx) begin\n"
                          f"      $display(\"FAIL: {name} unknown after reset: %h\", {name});\n"
                          f"      errors = errors + 1;\n"
                          f"    end")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n\n")
        handle.write("task inputs_zero;\n  begin\n" + "\n".join(zero) + "\n  end\nendtask\n\n")
        handle.write("task outputs_known;\n  begin\n" + "\n".join(checks) + "\n  end\nendtask\n\n")
        handle.write("`define NSY_CSR_PORTS " + ", ".join(connect) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
