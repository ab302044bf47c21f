#!/usr/bin/env python3
"""Build the unit and top-level tests with Verilator coverage, run them and summarize per unit."""
import argparse
import collections
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")
UNIT_FILE = re.compile(r"(?:^|/)rtl/nsy_([a-z0-9]+?)(?:_[a-z0-9_]+)?\.sv$")
UNITS = ["ain", "ddc", "pol", "tr", "eq", "cfe", "cpe", "fsy", "llr", "sup", "csr", "top"]


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(FIELD.findall("\x01" + key.lstrip("\x01")))
            points.append((fields, int(count)))
    return points


def unit_of(path):
    match = UNIT_FILE.search(path)
    if not match:
        return None
    name = match.group(1)
    return name if name in UNITS else "common"


def run_target(target, args, env):
    start = time.time()
    log_path = os.path.join(args.out, "logs", target + ".log")
    target_env = dict(env)
    target_env["NSY_COVER_FILE"] = os.path.join(os.path.abspath(args.out), "data", target)
    if target.startswith("test-top-") and not args.top_toggle:
        target_env["NSY_COVER_TOGGLE"] = "0"
    with open(log_path, "w") as log:
        try:
            proc = subprocess.run(["make", "--no-print-directory", target, "BUILD=" + os.path.join(args.out, "build"),
                                   "VERILATOR=verilator", "JOBS=1"],
                                  stdout=log, stderr=subprocess.STDOUT, env=target_env, timeout=args.timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = None
    files = glob.glob(os.path.join(args.out, "data", target + ".*.dat"))
    return target, code, len(files), time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cover")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200)
    parser.add_argument("--summary-only", action="store_true", help="summarize the data already written")
    parser.add_argument("--top-toggle", action="store_true",
                        help="toggle coverage in the top-level build too, which takes hours to compile")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.out, "data"), exist_ok=True)
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
    report = []
    if not args.summary_only:
        real = shutil.which("verilator")
        if real is None:
            print("cover: verilator not found", file=sys.stderr)
            return 1
        env = dict(os.environ)
        env["NSY_COVER_VERILATOR"] = real
        env["PATH"] = os.path.abspath("dv/cover/bin") + os.pathsep + env["PATH"]
        targets = args.targets or subprocess.run(["make", "-s", "test-list"], capture_output=True, text=True,
                                                 check=True).stdout.split()
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for target, code, files, elapsed in pool.map(lambda t: run_target(t, args, env), targets):
                state = "time-out" if code is None else ("pass" if code == 0 else "fail")
                line = "%-32s %-8s %3d data files %6.0f s" % (target, state, files, elapsed)
                print(line, flush=True)
                report.append(line)
                if files == 0:
                    report.append("%-32s no coverage data, so the run does not count" % target)
        # a --binary testbench also writes coverage.dat in the working folder
        if os.path.exists("coverage.dat"):
            os.remove("coverage.dat")

    data = sorted(glob.glob(os.path.join(args.out, "data", "*.dat")))
    if not data:
        print("cover: no coverage data", file=sys.stderr)
        return 1
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    annotate = os.path.join(args.out, "annotated")
    subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                   check=True, capture_output=True)

    # a point counts as covered when any instance of it was hit
    lines = collections.defaultdict(dict)
    toggles = collections.defaultdict(dict)
    user = {}
    for fields, count in read_points(merged):
        page = fields.get("page", "")
        path = fields.get("f", "")
        if page.startswith("v_user"):
            name = fields.get("h", "") + " " + fields.get("o", "")
            user[name.strip()] = user.get(name.strip(), 0) + count
            continue
        unit = unit_of(path)
        if unit is None:
            continue
        key = (path, int(fields.get("l", 0)), fields.get("o", ""), fields.get("n", ""))
        table = toggles if page.startswith("v_toggle") else lines
        table[unit][key] = table[unit].get(key, 0) + count

    report.append("")
    report.append("%-8s %18s %18s" % ("unit", "line and branch", "toggle"))
    for unit in UNITS + ["common"]:
        if unit not in lines and unit not in toggles:
            continue
        line_hit = sum(1 for c in lines[unit].values() if c)
        toggle_hit = sum(1 for c in toggles[unit].values() if c)
        report.append("%-8s %7d/%-6d %5.1f%% %7d/%-6d %5.1f%%" % (
            unit, line_hit, len(lines[unit]), 100.0 * line_hit / max(1, len(lines[unit])),
            toggle_hit, len(toggles[unit]), 100.0 * toggle_hit / max(1, len(toggles[unit]))))

    report.append("")
    report.append("cover points")
    for name in sorted(user):
        report.append("%10d  %s" % (user[name], name))

    report.append("")
    report.append("uncovered lines and branches")
    for unit in sorted(lines):
        for (path, number, what, _), count in sorted(lines[unit].items()):
            if count == 0:
                report.append("%-6s %s:%d %s" % (unit, os.path.relpath(path) if os.path.isabs(path) else path, number, what))

    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report[:report.index("uncovered lines and branches")]))
    print("report in %s" % os.path.join(args.out, "report.txt"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
