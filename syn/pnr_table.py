#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys

CHECKS = ("setup", "hold", "recovery", "removal")


def base_dir(work, kind, design):
    return os.path.join(work, kind, "asap7", design, "base")


def metric(path, key):
    with open(path) as handle:
        data = json.load(handle)
    if key not in data:
        raise KeyError(f"{key} missing in {path}")
    return data[key]


def corners(path):
    found = {}
    pattern = r"corner (\S+)" + "".join(rf" {check} (\S+)" for check in CHECKS) + r"\s*"
    with open(path) as handle:
        for line in handle:
            match = re.fullmatch(pattern, line)
            if not match:
                raise ValueError(f"unparsed line in {path}: {line.rstrip()}")
            found[match.group(1)] = [float(value) for value in match.groups()[1:]]
    return found


def unit_row(work, design, corner_names):
    """One table row and the list of sign-off violations of a routed unit."""
    logs = base_dir(work, "logs", design)
    reports = base_dir(work, "reports", design)
    slack = corners(os.path.join(reports, "pnr_corners.txt"))
    finish = os.path.join(logs, "6_report.json")
    route = os.path.join(logs, "5_2_route.json")
    row = [design]
    violations = []
    for name in corner_names:
        if name not in slack:
            raise KeyError(f"corner {name} missing for {design}")
        for check, value in zip(CHECKS, slack[name]):
            row.append(f"{value:+.1f}")
            if value < 0:
                violations.append(f"{check} slack {value:+.1f} ps at {name}")
    row.append(str(metric(finish, "finish__design__instance__count__stdcell")))
    row.append(str(metric(finish, "finish__design__instance__count__macros")))
    row.append(f"{metric(finish, 'finish__design__instance__area'):.0f}")
    row.append(f"{100 * metric(finish, 'finish__design__instance__utilization'):.1f}")
    drc = metric(route, "detailedroute__route__drc_errors")
    row.append(str(drc))
    if drc != 0:
        violations.append(f"{drc} router DRC violations")
    # the antenna report file lists violating nets only, so the counts come from the metrics
    nets = metric(route, "detailedroute__antenna__violating__nets")
    pins = metric(route, "detailedroute__antenna__violating__pins")
    row.append(f"{nets}/{pins}")
    if nets != 0 or pins != 0:
        violations.append(f"antenna violations on {nets} nets and {pins} pins")
    return row, violations


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", required=True, help="folder holding one flow work folder per unit")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    corner_names = args.corners.split()
    header = ["Unit"]
    for name in corner_names:
        header += [f"{name} {check} (ps)" for check in CHECKS]
    header += ["Std cells", "Macros", "Area (um2)", "Util. (%)", "DRC", "Antenna nets/pins"]

    rows = []
    failed = False
    for design in args.designs:
        try:
            row, violations = unit_row(os.path.join(args.flow, design), design, corner_names)
        except (OSError, KeyError, ValueError) as error:
            print(f"FAIL {design}: {error}", file=sys.stderr)
            failed = True
            continue
        rows.append(row)
        for violation in violations:
            print(f"FAIL {design}: {violation}", file=sys.stderr)
            failed = True

    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    print("  ".join(cell.ljust(width) for cell, width in zip(header, widths)))
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
