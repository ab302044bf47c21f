#!/usr/bin/env python3
"""Write the testbench's expected register map from the register table.

The output defines expect_cfg(), which builds the nsy_cfg_t that the
testbench's active register copies act[] should drive, expect_sts(), which
builds each status word from the status structs, and the list of nsy_cfg_t
fields that no register drives, found by reading the struct bodies in
nsy_pkg.sv.
"""
import re
import sys

import yaml

STS_PORTS = ("ain_sup_sts", "ddc_sup_sts", "pol_sup_sts", "tr_sup_sts", "eq_sup_sts",
             "cfe_sup_sts", "cpe_sup_sts", "fsy_sup_sts", "llr_sup_sts", "sup_csr_sts")


def struct_fields(pkg_text):
    structs = {}
    for match in re.finditer(r"typedef struct packed \{(.*?)\}\s*(\w+)\s*;", pkg_text, re.S):
        fields = []
        for line in match.group(1).split(";"):
            line = re.sub(r"//.*", "", line).strip()
            if not line:
                continue
            words = line.replace("]", "] ").split()
            fields.append((words[0], words[-1]))
        structs[match.group(2)] = fields
    return structs


def cfg_leaves(structs):
    leaves = []
    for ftype, name in structs["nsy_cfg_t"]:
        if ftype in structs:
            leaves += ["%s.%s" % (name, sub) for _, sub in structs[ftype]]
        else:
            leaves.append(name)
    return leaves


def leaf_type(structs, path):
    ftype = "nsy_cfg_t"
    for name in path.split("."):
        found = [t for t, n in structs.get(ftype, []) if n == name]
        if not found:
            return None
        ftype = found[0]
    return ftype


def main():
    table_path, pkg_path, out_path = sys.argv[1:4]
    with open(table_path) as handle:
        table = yaml.safe_load(handle)
    with open(pkg_path) as handle:
        structs = struct_fields(handle.read())

    lines = []
    targets = set()
    lines.append("function automatic nsy_cfg_t expect_cfg();")
    lines.append("  nsy_cfg_t cfg;")
    lines.append("  cfg = '0;")
    for reg in table["registers"]:
        for field in reg["fields"]:
            for target in (field.get("target") or "").split():
                if target in ("retune", "stats_snapshot"):
                    targets.add(target)
                    continue
                targets.add(re.sub(r"\[.*\]", "", target))
                hi = field["lsb"] + field["width"] - 1
                value = "act['h%03x][%d:%d]" % (reg["offset"], hi, field["lsb"])
                ftype = leaf_type(structs, re.sub(r"\[.*\]", "", target))
                if ftype and ftype.endswith("_e"):
                    value = "%s'(%s)" % (ftype, value)
                lines.append("  cfg.%s = %s;" % (target, value))
    lines.append("  return cfg;")
    lines.append("endfunction")
    lines.append("")

    args = ", ".join("input %s %s" % (port.split("_")[0] + "_sts_t", port) for port in STS_PORTS)
    lines.append("function automatic logic [31:0] expect_sts(input int unsigned offset, %s);" % args)
    lines.append("  logic [31:0] word;")
    lines.append("  word = '0;")
    lines.append("  case (offset)")
    for reg in table["registers"]:
        if reg["access"] != "ro":
            continue
        lines.append("    'h%03x: begin" % reg["offset"])
        for field in reg["fields"]:
            source = field.get("source", "")
            hi = field["lsb"] + field["width"] - 1
            if source in ("capture", "tap_window"):
                lines.append("      word[%d:%d] = 'x;" % (hi, field["lsb"]))
            elif source == "constant":
                lines.append("      word[%d:%d] = %d'h%x;" % (hi, field["lsb"], field["width"], field["reset"]))
            else:
                lines.append("      word[%d:%d] = %s;" % (hi, field["lsb"], source))
        lines.append("    end")
    lines.append("    default: word = 'x;")
    lines.append("  endcase")
    lines.append("  return word;")
    lines.append("endfunction")
    lines.append("")

    missing = [leaf for leaf in cfg_leaves(structs) if leaf not in targets]
    lines.append("localparam int UNMAPPED_FIELDS = %d;" % len(missing))
    lines.append("localparam string UNMAPPED_NAMES = \"%s\";" % " ".join(missing))
    lines.append("")
    with open(out_path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
