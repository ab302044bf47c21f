#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its catching test.

These are deliberate test bugs. Each one is applied to a private copy of rtl/,
never to the product. A mutant is killed when a test's closing line counts a
failed check or the simulator prints a failed assertion or a $stop. A build
error, a crash and a wall-clock time-out are no kill.
"""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from run_tests import load_known, read_log, run_group  # noqa: E402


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


def run(row, build, timeout, known):
    start = time.time()
    try:
        row, verdict, ran, cpu = run_tests(row, build, timeout, known)
    finally:
        # a mutant's Verilator build takes about 330 MB, most of it precompiled
        # headers; the compiler cache keeps what the next mutant reuses, so only the
        # test logs and the mutated copy of the RTL stay
        shutil.rmtree(os.path.join(os.path.abspath(os.path.join(build, row["id"])), "build"),
                      ignore_errors=True)
    return row, verdict, ran, time.time() - start, cpu


def outcome(log, code, entry):
    """killed, timeout, error or survived, for one test run against a mutant."""
    if code is None:
        return "timeout"
    # a listed known failure kills only by a failure that its entry does not expect
    if log.unexpected(entry):
        return "killed"
    if not log.closing or (code != 0 and (entry is None or log.exit != "Error 1")):
        return "error"
    return "survived"


def run_tests(row, build, timeout, known):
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
    verdict = "survived"
    cpu = 0.0
    ran = []
    for test in row["test"].split():
        ran.append(test)
        log_path = os.path.join(work, test + ".log")
        with open(log_path, "w") as log:
            code, seconds = run_group(["make", "--no-print-directory", test, "RTL_DIR=" + rtl_copy,
                                       "BUILD=" + os.path.join(work, "build")],
                                      log, timeout, compiler_cache(build))
            cpu += seconds
        result = outcome(read_log(log_path), code, known.get(test))
        if result == "killed":
            verdict = result
            break
        if result != "survived":
            verdict = result
    return row, verdict, ran, cpu


def newest(folders):
    # the mutant table and the lists beside the tests do not change a test's output
    stamp = 0.0
    for folder in folders:
        for root, _, names in os.walk(folder):
            if os.path.relpath(root).startswith(os.path.join("dv", "mutants")):
                continue
            for name in names:
                if not name.endswith((".txt", ".rst")):
                    stamp = max(stamp, os.path.getmtime(os.path.join(root, name)))
    return stamp


def baseline(test, logs, build, timeout, known):
    """The outcome of a test on the unmodified RTL, which must be survived.

    The kill rule is applied to the log that make test wrote, or to a run of the
    test on rtl/ when that log is missing or older than the RTL and testbenches,
    so that a test that fails or prints a kill line without any mutant scores no
    kill.
    """
    path = os.path.join(logs, test + ".log")
    if os.path.exists(path) and os.path.getmtime(path) > newest(["rtl", "dv"]):
        log = read_log(path)
        return test, outcome(log, 0 if log.exit is None else 2, known.get(test)), path
    work = os.path.abspath(os.path.join(build, "baseline"))
    os.makedirs(work, exist_ok=True)
    path = os.path.join(work, test + ".log")
    with open(path, "w") as log:
        code, _ = run_group(["make", "--no-print-directory", test, "BUILD=" + os.path.join(work, "build")],
                            log, timeout, compiler_cache(build))
    return test, outcome(read_log(path), code, known.get(test)), path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.txt")
    parser.add_argument("--known", default="dv/known_failing.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--logs", default="build/logs", help="the test logs of make test")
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
    # survivors still waiting for a new test are listed as known issues as mutant-<id>
    known = load_known(args.known)
    listed = {target[len("mutant-"):] for target in known if target.startswith("mutant-")}
    selected = [row for row in rows if row["unit"] in enabled and (not args.ids or row["id"] in args.ids)]
    selected.sort(key=lambda row: enabled.index(row["unit"]))
    # the mutants that took longest in an earlier run start first, and a mutant without
    # a recorded time is weighed by the times of its tests
    times = read_times(args.times)
    mutant_times = read_times(args.mutant_times)
    if times or mutant_times:
        selected.sort(key=lambda row: -mutant_times.get(row["id"], sum(
            times.get(test, 0.0) for test in row["test"].split())))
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
    tests = sorted({test for row in runnable for test in row["test"].split()})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        unsound = []
        for test, result, path in pool.map(lambda t: baseline(t, args.logs, args.build, args.timeout, known), tests):
            if result != "survived":
                unsound.append(test)
                print("%s is scored %s without a mutant, see %s" % (test, result, path), flush=True)
        if unsound:
            print("0 passed, %d failed" % len(unsound))
            return 1
        print("%d tests scored without a kill on the unmodified RTL" % len(tests), flush=True)
        for row, verdict, ran, elapsed, cpu in pool.map(lambda r: run(r, args.build, args.timeout, known),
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
