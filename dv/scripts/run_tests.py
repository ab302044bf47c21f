#!/usr/bin/env python3
"""Run make test targets in parallel and score them by their closing lines."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

CLOSING = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed(?:, \d+ skipped)?\s*$")


def load_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                target, _, reason = line.partition(" ")
                known[target] = reason.strip()
    return known


def run_target(target, build, timeout):
    log_dir = os.path.join(build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, target + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        try:
            proc = subprocess.run(["make", "--no-print-directory", target, "BUILD=" + build],
                                  stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = None
    elapsed = time.time() - start
    passed = failed = 0
    closing_seen = False
    with open(log_path, errors="replace") as log:
        for line in log:
            match = CLOSING.match(line.strip())
            if match:
                closing_seen = True
                passed += int(match.group(1))
                failed += int(match.group(2))
    if code is None:
        verdict, why = "FAIL", "wall-clock time-out"
    elif code != 0:
        verdict, why = "FAIL", "exit code %d" % code
    elif not closing_seen:
        verdict, why = "FAIL", "no closing line"
    elif failed or not passed:
        verdict, why = "FAIL", "%d checks failed, %d passed" % (failed, passed)
    else:
        verdict, why = "PASS", "%d checks passed" % passed
    return target, verdict, why, elapsed, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build")
    parser.add_argument("--known", default="")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    if not args.targets:
        print("no test targets found")
        print("0 passed, 1 failed")
        return 1

    known = load_known(args.known)
    build = os.path.abspath(args.build)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_target, t, build, args.timeout) for t in args.targets]
        for future in concurrent.futures.as_completed(futures):
            target, verdict, why, elapsed, log_path = future.result()
            results.append((target, verdict, why))
            tail = ""
            if verdict == "FAIL":
                with open(log_path, errors="replace") as log:
                    tail = "".join(log.readlines()[-15:])
                if target in known:
                    verdict = "KNOWN"
                    why += " (known issue: %s)" % known[target]
            print("%-6s %-28s %6.1fs  %s" % (verdict, target, elapsed, why), flush=True)
            if tail and verdict == "FAIL":
                print("       --- tail of %s" % log_path)
                print("       " + tail.replace("\n", "\n       "))

    passed = sum(1 for _, v, _ in results if v == "PASS")
    failed = len(results) - passed
    unexpected = [t for t, v, _ in results if v != "PASS" and t not in known]
    stale = [t for t, v, _ in results if v == "PASS" and t in known]
    for target in stale:
        print("note: %s passes but is listed as a known issue" % target)
    print("known issues failing: %d" % sum(1 for t, v, _ in results if v != "PASS" and t in known))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
