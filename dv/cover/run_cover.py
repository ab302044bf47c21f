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

import return_arms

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


def source_name(path):
    match = re.search(r"(?:^|/)(rtl/[^/]+)$", path)
    return match.group(1) if match else path


def unit_of(path):
    match = UNIT_FILE.search(path)
    if not match:
        return None
    name = match.group(1)
    return name if name in UNITS else "common"


def write_exclusions(table, config):
    """coverage_off ranges of the functions named in the table, found in the current RTL."""
    excluded = []
    ranges = []
    lines = ["`verilator_config"]
    with open(table) as handle:
        for row in handle:
            if not row.strip() or row.startswith("#"):
                continue
            path, function, reason = row.split(None, 2)
            start = end = None
            with open(path) as source:
                for number, text in enumerate(source, 1):
                    if start is None and re.search(r"\bfunction\b.*\b%s\s*\(" % re.escape(function), text):
                        start = number
                    elif start is not None and re.match(r"\s*endfunction\b", text):
                        end = number
                        break
            if start is None or end is None:
                raise SystemExit("cover: function %s not found in %s" % (function, path))
            lines.append('coverage_off -file "*%s" -lines %d-%d' % (path, start, end))
            excluded.append("%s:%d-%d %s: %s" % (path, start, end, function, reason.strip()))
            ranges.append((path, start, end))
    with open(config, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return excluded, ranges


def run_make(target, args, env, jobs=1):
    log_path = os.path.join(args.out, "logs", target + ".log")
    with open(log_path, "w") as log:
        try:
            proc = subprocess.run(["make", "--no-print-directory", target, "BUILD=" + os.path.join(args.out, "build"),
                                   "VERILATOR=verilator", "JOBS=%d" % jobs],
                                  stdout=log, stderr=subprocess.STDOUT, env=env, timeout=args.timeout)
            return proc.returncode
        except subprocess.TimeoutExpired:
            return None


def top_env(env, args):
    # toggle coverage of the whole top is left to the unit tests unless asked for
    top = dict(env)
    if not args.top_toggle:
        top["NSY_COVER_TOGGLE"] = "0"
    return top


def run_target(target, args, env):
    start = time.time()
    target_env = top_env(env, args) if target.startswith("test-top-") else dict(env)
    target_env["NSY_COVER_FILE"] = os.path.join(os.path.abspath(args.out), "data", target)
    code = run_make(target, args, target_env)
    files = glob.glob(os.path.join(args.out, "data", target + ".*.dat"))
    return target, code, len(files), time.time() - start


def builds_rtl(target, args):
    # the channel emulator self-test is plain C++ and never calls verilator
    with open(os.path.join(args.out, "logs", target + ".log"), errors="replace") as log:
        return "verilator" in log.read()


def run_top_build(args, env):
    # built once before its tests, because two tests that start together would
    # each verilate it again with their own bind file
    start = time.time()
    code = run_make("top-build", args, top_env(env, args), jobs=args.jobs)
    return code, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cover")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200)
    parser.add_argument("--summary-only", action="store_true", help="summarize the data already written")
    parser.add_argument("--top-toggle", action="store_true",
                        help="toggle coverage in the top-level build too, which takes hours to compile")
    parser.add_argument("--exclude", default="dv/cover/exclude.txt", help="functions left out of line coverage")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.out, "data"), exist_ok=True)
    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
    report = []
    missing = []
    config = os.path.abspath(os.path.join(args.out, "exclude.vlt"))
    excluded, ranges = write_exclusions(args.exclude, config)
    if not args.summary_only:
        real = shutil.which("verilator")
        if real is None:
            print("cover: verilator not found", file=sys.stderr)
            return 1
        env = dict(os.environ)
        env["NSY_COVER_VERILATOR"] = real
        env["NSY_COVER_CONFIG"] = config
        env["PATH"] = os.path.abspath("dv/cover/bin") + os.pathsep + env["PATH"]
        targets = args.targets or subprocess.run(["make", "-s", "test-list"], capture_output=True, text=True,
                                                 check=True).stdout.split()
        top_targets = [t for t in targets if t.startswith("test-top-")]
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            build = pool.submit(run_top_build, args, env) if top_targets else None
            futures = [pool.submit(run_target, t, args, env) for t in targets if t not in top_targets]
            if build is not None:
                code, elapsed = build.result()
                state = "time-out" if code is None else ("built" if code == 0 else "fail")
                line = "%-32s %-8s %6.0f s" % ("top-build", state, elapsed)
                print(line, flush=True)
                report.append(line)
                if code == 0:
                    futures += [pool.submit(run_target, t, args, env) for t in top_targets]
                else:
                    for target in top_targets:
                        report.append("%-32s not run, the top-level build failed" % target)
                        missing.append(target)
            for future in futures:
                target, code, files, elapsed = future.result()
                state = "time-out" if code is None else ("pass" if code == 0 else "fail")
                line = "%-32s %-8s %3d data files %6.0f s" % (target, state, files, elapsed)
                print(line, flush=True)
                report.append(line)
                if files == 0 and not builds_rtl(target, args):
                    report.append("%-32s builds no RTL, so it has no coverage data" % target)
                elif files == 0:
                    report.append("%-32s no coverage data, so the run does not count" % target)
                    missing.append(target)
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
        # data of a build made before an exclusion was listed still holds its points
        number = int(fields.get("l", 0))
        if any(source_name(path) == name and start <= number <= end for name, start, end in ranges):
            continue
        if unit is None:
            continue
        # the same source is named by an absolute path in some builds and a relative one in others
        key = (source_name(path), int(fields.get("l", 0)), fields.get("o", ""), fields.get("n", ""))
        table = toggles if page.startswith("v_toggle") else lines
        table[unit][key] = table[unit].get(key, 0) + count

    # arms that return from a function, counted from the points around them
    arms = []
    sources = collections.defaultdict(lambda: collections.defaultdict(int))
    for unit in lines:
        for (path, number, what, _), count in lines[unit].items():
            sources[(unit, path)][(number, what)] += count
    for (unit, path), points in sorted(sources.items()):
        skip = [(start, end) for name, start, end in ranges if name == path]
        for arm in return_arms.recover(path, points, skip):
            arm["unit"] = unit
            arm["path"] = path
            arms.append(arm)
            if arm["state"] != "recovered" or not arm["count"]:
                continue
            for key in lines[unit]:
                if key[:3] == (path, arm["line"], arm["kind"]) and lines[unit][key] == 0:
                    lines[unit][key] = arm["count"]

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
    report.append("excluded from line coverage")
    report.extend(excluded)

    report.append("")
    report.append("cover points")
    for name in sorted(user):
        report.append("%10d  %s" % (user[name], name))

    names = collections.defaultdict(int)
    for name, count in user.items():
        names[name.split()[-1]] += count
    report.append("cover points never hit: %s" % (" ".join(sorted(n for n, c in names.items() if not c)) or "none"))

    report.append("")
    report.append("arms that return from a function, counted as the calls that reach the if less its other arms")
    for arm in arms:
        where = "%-6s %s:%d %s (%s)" % (arm["unit"], arm["path"], arm["line"], arm["kind"], arm["function"])
        if arm["state"] == "recovered":
            report.append("%s taken %d of %d reached" % (where, arm["count"], arm["reach"]))
        elif arm["state"] == "group":
            report.append("%s not known alone, the returning arms of its if were taken %d times together of %d"
                          % (where, arm["count"], arm["reach"]))
        else:
            report.append("%s not known, %s" % (where, arm["state"]))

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
    if missing:
        print("cover: no coverage data from %s" % " ".join(missing), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
