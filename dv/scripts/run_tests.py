#!/usr/bin/env python3
"""Run make test targets in parallel and score them by their closing lines."""
import argparse
import fnmatch
import os
import re
import signal
import subprocess
import sys
import threading
import time

CLOSING = re.compile(r"^(?:[\w-]+:\s*)?(\d+) passed, (\d+) failed(?:, \d+ skipped)?\s*$")
FAILURE = re.compile(r"^FAIL\b")
# the simulator's own lines for a failed assertion and for $stop
ASSERTION = re.compile(r"%Error: \S+: Assertion failed")
STOP = re.compile(r"%Error: \S+: Verilog \$stop")
VERDICT = re.compile(r"%Fatal: ")
MAKE_EXIT = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^]]*\] (.*?)\s*$")


class Known:
    """One entry of the known failures: the reason and the FAIL lines it expects."""

    def __init__(self, target, reason):
        self.target = target
        self.reason = reason
        self.checks = []

    def expects(self, line):
        return any(pattern.fullmatch(line) for pattern in self.checks)


def load_known(path):
    """Entries of the known failures by target.

    A line that starts in the first column names a make target (or a surviving
    mutant as mutant-<id>) and gives the reason. Each indented line below it is a
    FAIL line that the target is expected to print, in which * stands for any text.
    """
    known = {}
    if not path:
        return known
    entry = None
    with open(path) as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            where = "%s:%d" % (path, number)
            if line[0].isspace():
                if entry is None or entry.target.startswith("mutant-"):
                    raise ValueError("%s: an expected FAIL line belongs under a make target" % where)
                if not FAILURE.match(line.strip()):
                    raise ValueError("%s: an expected line must start with FAIL" % where)
                entry.checks.append(re.compile(".*".join(map(re.escape, line.strip().split("*")))))
                continue
            target, _, reason = line.partition(" ")
            if not reason.strip():
                raise ValueError("%s: %s gives no reason" % (where, target))
            if target in known:
                raise ValueError("%s: %s is listed twice" % (where, target))
            entry = known[target] = Known(target, reason.strip())
    for entry in known.values():
        if not entry.checks and not entry.target.startswith("mutant-"):
            raise ValueError("%s: %s names no FAIL line that it expects" % (path, entry.target))
    return known


class Log:
    """What a test log shows: its closing lines, FAIL lines, simulator lines and make's exit."""

    def __init__(self, text):
        self.closing = False
        self.passed = self.failed = 0
        self.failures = []
        self.assertions = []
        self.exit = None
        previous = ""
        for raw in text.splitlines():
            line = raw.strip()
            match = CLOSING.match(line)
            if match:
                self.closing = True
                self.passed += int(match.group(1))
                self.failed += int(match.group(2))
            if FAILURE.match(line):
                self.failures.append(line)
            # a $stop that follows a $fatal ends the testbench after its own verdict,
            # which its closing line already counts
            if ASSERTION.search(line) or (STOP.search(line) and not VERDICT.search(previous)):
                self.assertions.append(line)
            match = MAKE_EXIT.match(line)
            if match:
                self.exit = match.group(1)
            previous = line

    def unexpected(self, entry=None):
        """The failures that neither a passing run nor the known failure entry allows."""
        found = ["simulator: " + line for line in self.assertions]
        if entry is None:
            if self.failed:
                found.append("%d checks failed" % self.failed)
            return found
        found += ["not listed: " + line for line in self.failures if not entry.expects(line)]
        if self.failed > len(self.failures):
            found.append("%d checks failed and %d FAIL lines" % (self.failed, len(self.failures)))
        return found


def read_log(path):
    with open(path, errors="replace") as log:
        return Log(log.read())


def load_times(path):
    times = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 2 and not line.startswith("#"):
                    times[fields[0]] = float(fields[1])
    return times


def run_group(command, log, timeout, env=None):
    """Exit code (None after a time-out) and processor seconds of a command and its children."""
    proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env, start_new_session=True)
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return proc.returncode, usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            # the simulator and compilers run below make, so the whole group goes
            os.killpg(proc.pid, signal.SIGKILL)
            _, _, usage = os.wait4(proc.pid, 0)
            proc.returncode = -9
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def run_make(target, build, log_path, timeout):
    with open(log_path, "w") as log:
        return run_group(["make", "--no-print-directory", target, "BUILD=" + build], log, timeout)


def score(log_path, code, entry=None):
    """PASS, KNOWN or FAIL and the reason, for a target with or without a known failure entry."""
    log = read_log(log_path)
    if code is None:
        return "FAIL", "wall-clock time-out"
    if entry is None:
        if code != 0:
            return "FAIL", "exit code %d" % code
        if not log.closing:
            return "FAIL", "no closing line"
        if log.failed or not log.passed:
            return "FAIL", "%d checks failed, %d passed" % (log.failed, log.passed)
        return "PASS", "%d checks passed" % log.passed
    # a listed target fails only the checks of its entry, and by its own failure exit
    if not log.closing:
        return "FAIL", "exit code %d without a closing line" % code
    if code == 0 and not log.failed and log.passed and not log.assertions:
        return "PASS", "%d checks passed" % log.passed
    unexpected = log.unexpected(entry)
    if unexpected:
        return "FAIL", "; ".join(unexpected[:3])
    if not log.failed:
        return "FAIL", "exit code %d with no failed check" % code
    if log.exit != "Error 1":
        return "FAIL", "ended by %s, not by the testbench's failure exit" % (log.exit or "exit code %d" % code)
    return "KNOWN", "%d checks failed as listed, %d passed" % (log.failed, log.passed)


class Scheduler:
    """Start the shared builds first, then the ready targets, heaviest first."""

    def __init__(self, args, targets, builds, times):
        self.args = args
        self.build = os.path.abspath(args.build)
        self.times = times
        self.builds = sorted(builds, key=lambda name: times.get(name, 0.0), reverse=True)
        self.waiting = {name: [t for t in targets if fnmatch.fnmatch(t, pattern)]
                        for name, pattern in builds.items()}
        gated = {t for group in self.waiting.values() for t in group}
        self.ready = [t for t in targets if t not in gated]
        self.lock = threading.Condition()
        self.running = 0
        self.results = []
        self.failed_builds = {}
        self.log_dir = os.path.join(self.build, "logs")
        os.makedirs(self.log_dir, exist_ok=True)

    def weight(self, target):
        # a target without a recorded time goes early, because it may be long
        return self.times.get(target, max(self.times.values(), default=0.0) + 1.0)

    def next_job(self):
        if self.builds:
            return self.builds.pop(0), True
        if not self.ready:
            return None, False
        self.ready.sort(key=self.weight)
        return self.ready.pop(), False

    def worker(self):
        while True:
            with self.lock:
                target, is_build = self.next_job()
                while target is None and self.running:
                    self.lock.wait()
                    target, is_build = self.next_job()
                if target is None:
                    self.lock.notify_all()
                    return
                self.running += 1
            self.execute(target, is_build)
            with self.lock:
                self.running -= 1
                self.lock.notify_all()

    def execute(self, target, is_build):
        start = time.time()
        log_path = os.path.join(self.log_dir, target + ".log")
        if not is_build and target in self.failed_builds:
            with open(log_path, "w") as log:
                log.write("not run, its build %s failed\n" % self.failed_builds[target])
            self.report(target, "FAIL", "build %s failed" % self.failed_builds[target], 0.0, 0.0, log_path)
            return
        code, cpu = run_make(target, self.build, log_path, self.args.timeout)
        elapsed = time.time() - start
        if is_build:
            verdict = "BUILT" if code == 0 else "FAIL"
            why = "shared build" if code == 0 else ("wall-clock time-out" if code is None else "exit code %d" % code)
            with self.lock:
                dependents = self.waiting.pop(target, [])
                if code != 0:
                    for dependent in dependents:
                        self.failed_builds[dependent] = target
                self.ready.extend(dependents)
                self.results.append((target, verdict, cpu))
            self.print_line(verdict, target, elapsed, cpu, why, log_path if code != 0 else None)
            return
        verdict, why = score(log_path, code, self.args.known_map.get(target))
        self.report(target, verdict, why, elapsed, cpu, log_path)

    def report(self, target, verdict, why, elapsed, cpu, log_path):
        tail_path = log_path if verdict == "FAIL" else None
        if target in self.args.known_map and verdict != "PASS":
            why += " (known issue: %s)" % self.args.known_map[target].reason
        with self.lock:
            self.results.append((target, verdict, cpu))
        self.print_line(verdict, target, elapsed, cpu, why, tail_path)

    def print_line(self, verdict, target, elapsed, cpu, why, tail_path):
        text = "%-6s %-32s %6.1f s %7.1f s cpu  %s\n" % (verdict, target, elapsed, cpu, why)
        if tail_path:
            with open(tail_path, errors="replace") as log:
                tail = "".join(log.readlines()[-15:])
            text += "       --- tail of %s\n       %s\n" % (tail_path, tail.replace("\n", "\n       "))
        with self.lock:
            sys.stdout.write(text)
            sys.stdout.flush()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default="build")
    parser.add_argument("--known", default="")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--times", default="", help="processor seconds per target, heaviest started first")
    parser.add_argument("--write-times", default="", help="write the processor seconds of this run")
    parser.add_argument("--shared-build", action="append", default=[], metavar="TARGET=PATTERN",
                        help="make TARGET first, then the targets that match PATTERN")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    if not args.targets:
        print("no test targets found")
        print("0 passed, 1 failed")
        return 1

    args.known_map = load_known(args.known)
    builds = dict(item.split("=", 1) for item in args.shared_build)
    start = time.time()
    scheduler = Scheduler(args, list(dict.fromkeys(args.targets)), builds, load_times(args.times))
    workers = [threading.Thread(target=scheduler.worker) for _ in range(max(1, args.jobs))]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()

    results = [(t, v) for t, v, _ in scheduler.results if t not in builds]
    known = args.known_map
    passed = sum(1 for _, v in results if v == "PASS")
    failed = len(results) - passed
    unexpected = [t for t, v, _ in scheduler.results if v == "FAIL"]
    stale = [t for t, v in results if v == "PASS" and t in known]
    for target in stale:
        print("note: %s passes but is listed as a known issue" % target)
    cpu = sum(c for _, _, c in scheduler.results)
    print("wall time %.0f s, %.0f processor seconds, %d jobs" % (time.time() - start, cpu, args.jobs))
    if args.write_times:
        with open(args.write_times, "w") as handle:
            handle.write("# processor seconds per make test target, written by dv/scripts/run_tests.py --write-times\n")
            for target, _, seconds in sorted(scheduler.results, key=lambda r: -r[2]):
                handle.write("%-32s %7.1f\n" % (target, seconds))
    print("known issues failing as listed: %d" % sum(1 for _, v in results if v == "KNOWN"))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
