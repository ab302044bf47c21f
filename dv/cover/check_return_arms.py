#!/usr/bin/env python3
"""Recovered counts of returning arms against the calls of a small module with known counts."""
import argparse
import collections
import os
import re
import subprocess
import sys

import return_arms

FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")
HERE = os.path.dirname(os.path.abspath(__file__))
SOURCE = os.path.join(HERE, "nsy_cover_arms.sv")
VALUES = range(-20, 31)


def expected():
    """(function, condition) to calls, from the conditions of nsy_cover_arms.sv."""
    counts = collections.Counter()
    for value in VALUES:
        if value > 10:
            counts[("clamp", "value > 10")] += 1
        elif value < -10:
            counts[("clamp", "value < -10")] += 1
        if value == 0:
            counts[("steps", "value == 0")] += 1
        elif value < 0:
            counts[("steps", "value < 0")] += 1
            if value < -5:
                counts[("steps", "value < -5")] += 1
        elif 2 * value > 40:
            counts[("steps", "twice > 40")] += 1
        if min(value, 3) == 2:
            counts[("first_if", "result == 2")] += 1
        if value < 0:
            counts[("pick", "value < 0")] += 1
        elif value > 25:
            counts[("pick", "value > 25")] += 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cover-arms")
    args = parser.parse_args()
    obj = os.path.abspath(os.path.join(args.out, "obj"))
    os.makedirs(obj, exist_ok=True)
    subprocess.run(["verilator", "--binary", "--coverage-line", "-Wno-fatal", "--top-module", "nsy_cover_arms",
                    "-Mdir", obj, SOURCE], check=True, stdout=subprocess.DEVNULL)
    data = os.path.join(os.path.abspath(args.out), "coverage.dat")
    subprocess.run([os.path.join(obj, "Vnsy_cover_arms"), "+verilator+coverage+file+" + data], check=True,
                   stdout=subprocess.DEVNULL)

    points = collections.defaultdict(int)
    with open(data, errors="replace") as handle:
        for line in handle:
            if line.startswith("C '"):
                key, count = line[3:].rsplit("' ", 1)
                fields = dict(FIELD.findall("\x01" + key.lstrip("\x01")))
                points[(int(fields["l"]), fields["o"])] += int(count)

    with open(SOURCE) as handle:
        text = handle.read().splitlines()
    want = expected()
    arms = return_arms.recover(SOURCE, points)
    for arm in arms:
        arm["condition"] = re.search(r"\bif\s*\((.*)\)", text[arm["line"] - 1]).group(1)
        arm["truth"] = want[(arm["function"], arm["condition"])]
    failed = 0
    for arm in arms:
        if arm["state"] == "recovered":
            ok = arm["count"] == arm["truth"]
            got = "%d" % arm["count"]
        elif arm["state"] == "group":
            group = [other for other in arms if other["state"] == "group" and other["function"] == arm["function"]]
            ok = arm["count"] == sum(other["truth"] for other in group)
            got = "group %d" % arm["count"]
        else:
            ok = False
            got = arm["state"]
        failed += not ok
        print("%-4s %s line %d (%s): %s, %d calls" % ("ok" if ok else "FAIL", arm["function"], arm["line"],
                                                     arm["condition"], got, arm["truth"]))
    # every returning arm of the module is found, and the two of clamp only as a group
    kinds = collections.Counter(arm["state"] for arm in arms)
    complete = kinds == collections.Counter({"recovered": 7, "group": 2})
    failed += not complete
    print("%-4s %d arms recovered and %d in a group, 7 and 2 wanted" % ("ok" if complete else "FAIL",
                                                                       kinds["recovered"], kinds["group"]))
    print("%d passed, %d failed" % (len(arms) + 1 - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
