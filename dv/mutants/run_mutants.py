#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its catching test.

These are deliberate test bugs. Each one is applied to a private copy of rtl/,
never to the product. A mutant counts as killed only when its test reports a
failed check or an assertion; a build error or a wall-clock time-out is not a
kill.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from run_tests import run_group  # noqa: E402

CLOSING = re.compile(r"^(?:[\w-]+:\s*)?(\d+) passed, (\d+) failed")
ASSERTION = re.compile(r"Assertion failed|watchdog|MISMATCH|%Error: .*\$stop", re.IGNORECASE)


def load(path):
    with open(path) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def apply(row, work):
    rtl_copy = os.path.join(work, "rtl")
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree("rtl", rtl_copy)
    shutil.copytree("syn", os.path.join(work, "syn"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # a moved line is followed only when its text is unique in the file, because
        # the nearest copy of a repeated line (a reset and a flush branch) can be
        # different logic
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return rtl_copy


def compiler_cache(build):
    # Verilator rewrites every file it generates, but most of them come out the same
    # for every mutant of a unit, so the C++ compiler runs through ccache when it is
    # installed. OBJCACHE set to empty turns the cache off.
    env = dict(os.environ)
    if "OBJCACHE" not in env and shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    if env.get("OBJCACHE") == "ccache":
        env.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(build, "ccache")))
        # every mutant builds in its own folder, and the paths below the clone must not
        # split the cache
        env.setdefault("CCACHE_BASEDIR", os.getcwd())
        env.setdefault("CCACHE_NOHASHDIR", "1")
        env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def run(row, build, timeout, failing):
    start = time.time()
    try:
        row, verdict, ran, cpu = run_tests(row, build, timeout, failing)
    finally:
        # a mutant's Verilator build takes about 330 MB, most of it precompiled
        # headers; the compiler cache keeps what the next mutant reuses, so only the
        # test log and the mutated copy of the RTL stay
        shutil.rmtree(os.path.join(os.path.abspath(os.path.join(build, row["id"])), "build"),
                      ignore_errors=True)
    return row, verdict, ran, time.time() - start, cpu


def run_tests(row, build, timeout, failing):
    work = os.path.abspath(os.path.join(build, row["id"]))
    rtl_copy = apply(row, work)
    if rtl_copy is None:
        return row, "line-moved", [], 0.0
    # the mutated line sits in one unit, so linting that unit alone decides whether the copy builds
    unit_files = [os.path.join(rtl_copy, name) for name in ("nsy_pkg.sv", "nsy_rst_sync.sv", "nsy_ram_sp.sv", "nsy_ram_1r1w.sv")]
    lint = subprocess.run(["verilator", "--lint-only", "--top-module", "nsy_" + row["unit"]] + unit_files +
                          ["-F", os.path.join(rtl_copy, "nsy_common.f"),
                           "-F", os.path.join(rtl_copy, "nsy_%s.f" % row["unit"])],
                          capture_output=True, text=True)
    if lint.returncode != 0:
        print("%s %s\n%s" % (row["id"], "no-build", lint.stderr[-400:]), flush=True)
        return row, "no-build", [], 0.0
    log_path = os.path.join(work, "test.log")
    verdict = "survived"
    cpu = 0.0
    ran = []
    # a test that fails without the mutant proves nothing, so it is not run
    for test in [name for name in row["test"].split() if name not in failing]:
        ran.append(test)
        with open(log_path, "a") as log:
            code, seconds = run_group(["make", "--no-print-directory", test, "RTL_DIR=" + rtl_copy,
                                       "BUILD=" + os.path.join(work, "build")],
                                      log, timeout, compiler_cache(build))
            cpu += seconds
        with open(log_path, errors="replace") as log:
            text = log.read()
        failed = sum(int(m.group(2)) for m in map(CLOSING.match, text.splitlines()) if m)
        if code is None:
            verdict = "timeout"
        elif failed or ASSERTION.search(text):
            verdict = "killed"
            break
        elif code != 0:
            verdict = "error"
    return row, verdict, ran, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.txt")
    parser.add_argument("--known", default="dv/known_failing.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--times", default="dv/scripts/test_times.txt",
                        help="processor seconds per test target, to start the longest mutants first")
    parser.add_argument("--mutant-times", default="dv/mutants/mutant_times.txt",
                        help="processor seconds per mutant of an earlier run, ahead of the test times")
    parser.add_argument("--write-times", default="", help="write the processor seconds of this run per mutant")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("ids", nargs="*", help="run only these mutants")
    args = parser.parse_args()

    rows = load(args.table)
    # units start in the order of enabled.txt, which lists the slowest first, so
    # that the last mutants to finish are short ones
    enabled = read_ids(args.enabled)
    waived = read_ids(args.waived)
    proved = read_ids(args.equivalent)
    # survivors still waiting for a new test are listed as known issues, with the
    # known failing tests
    listed = set()
    failing = set()
    if os.path.exists(args.known):
        with open(args.known) as handle:
            for line in handle:
                if line.startswith("mutant-"):
                    listed.add(line.split()[0][len("mutant-"):])
                elif line.strip() and not line.startswith("#"):
                    failing.add(line.split()[0])
    selected = [row for row in rows if row["unit"] in enabled and (not args.ids or row["id"] in args.ids)]
    selected.sort(key=lambda row: enabled.index(row["unit"]))
    # the mutants that took longest in an earlier run start first, and a mutant without
    # a recorded time is weighed by the times of its tests
    times = read_times(args.times)
    mutant_times = read_times(args.mutant_times)
    if times or mutant_times:
        selected.sort(key=lambda row: -mutant_times.get(row["id"], sum(
            times.get(test, 0.0) for test in row["test"].split() if test not in failing)))
    print("%d of %d mutants belong to units in CI" % (len(selected), len(rows)))

    # a mutant proved or shown equivalent cannot be killed, so its tests are not run
    skipped = [row for row in selected if row["id"] in proved or row["id"] in waived]
    for row in skipped:
        reason = "proved equivalent (make prove-mutants)" if row["id"] in proved else "waived as equivalent"
        print("%-4s %-5s not run, %s" % (row["id"], row["unit"], reason))
    runnable = [row for row in selected if row not in skipped]

    results = []
    seconds = {}
    total_cpu = 0.0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, verdict, ran, elapsed, cpu in pool.map(lambda r: run(r, args.build, args.timeout, failing),
                                                        runnable):
            results.append((row, verdict))
            seconds[row["id"]] = cpu
            total_cpu += cpu
            print("%-4s %-5s %-9s %5.0f s %5.0f s cpu in make  %-9s %s:%s  ran %s" % (
                row["id"], row["unit"], verdict, elapsed, cpu, row["operator"], row["file"], row["line"],
                " ".join(ran) or "nothing"), flush=True)
    print("wall time %.0f s, %.0f processor seconds in make, for %d mutants at %d jobs" % (
        time.time() - start, total_cpu, len(results), args.jobs))
    if args.write_times:
        with open(args.write_times, "w") as handle:
            handle.write("# processor seconds in make per mutant, written by dv/mutants/run_mutants.py --write-times\n")
            for name, value in sorted(seconds.items(), key=lambda item: -item[1]):
                handle.write("%-6s %7.1f\n" % (name, value))

    killed = sum(1 for _, v in results if v == "killed")
    for row, verdict in results:
        if verdict != "killed" and row["id"] in listed:
            print("%s %s is listed as a known issue" % (row["id"], verdict))
    bad = [row["id"] for row, v in results if v != "killed" and row["id"] not in listed]
    print("%d passed, %d failed" % (killed, len(results) - killed))
    return 1 if bad or not (results or skipped) else 0


def read_times(path):
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 2 and not line.startswith("#"):
                    times[fields[0]] = float(fields[1])
    return times


def read_ids(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]


if __name__ == "__main__":
    sys.exit(main())
