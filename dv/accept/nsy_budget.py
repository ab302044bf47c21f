#!/usr/bin/env python3
"""Loss budget: the acceptance 1 loss of the bit-accurate model chain with one stage at a time in floating point."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import nsy_accept  # noqa: E402

# stages the model replaces by their floating-point form; none is the bit-accurate chain on the
# block's nsy_fsy feedback, feedback the bit-accurate chain on its own, which every stage row
# uses and is measured against, and late the chain of none counted from a later frame
STAGES = ("none", "feedback", "ddc", "interpolator", "equalizer", "carrier", "llr", "late")
BASE = {"ddc": "feedback", "interpolator": "feedback", "equalizer": "feedback", "carrier": "feedback",
        "llr": "feedback", "late": "none", "feedback": "none"}
LATE_FRAMES = 64
MODES = {
    "sp-bpsk": (nsy_accept.ber_bpsk, [6.5, 7.0, 7.5, 8.0, 8.5, 9.0, 10.0], 1),
    "dp-qpsk": (nsy_accept.ber_qpsk, [9.5, 10.0, 10.5, 11.0, 11.5, 12.0, 13.0], 2),
}


def point(args, mode, stage, esn0_db, bits_scale):
    settle = LATE_FRAMES if stage == "late" else nsy_accept.SETTLE_FRAMES
    command = [args.rtl, "budget", str(args.seed), f"{esn0_db}", str(nsy_accept.MIN_ERRORS),
               str(bits_scale * args.bits), str(args.cycles), str(settle), mode,
               "none" if stage == "late" else stage]
    environment = dict(os.environ, NSY_CHAIN_EQ=f"0x{nsy_accept.EQ_SETTINGS[args.eq]:08x}")
    result = subprocess.run(command, capture_output=True, text=True, env=environment)
    match = re.search(r"budget esn0_db \S+ bits (\d+) errors (\S+) zero_llrs (\d+)", result.stdout)
    missing = re.search(r"(\d+) delivered codewords without a model codeword", result.stdout)
    if not match:
        return 0, 0.0, 0, f"no result line (exit {result.returncode})"
    if missing and int(missing.group(1)):
        # the model's own frame numbers departed from the block's, so the codewords cannot be paired
        return 0, 0.0, 0, f"not measured, {missing.group(1)} codewords without a model codeword"
    return int(match.group(1)), float(match.group(2)), int(match.group(3)), ""


def sweep(args, mode, stage):
    curve, grid, bits_scale = MODES[mode]
    rows = []
    points = []
    unpaired = 0
    for esn0_db in grid:
        bits, errors, zeros, note = point(args, mode, stage, esn0_db, bits_scale)
        ber = errors / bits if bits else 1.0
        rows.append(f"  {mode:8s} {stage:8s} {esn0_db:6.2f} dB  bits {bits:8d}  errors {errors:7.1f}  "
                    f"zero LLRs {zeros:6d}  BER {ber:9.3e}  theory {curve(esn0_db):9.3e}  {note}")
        if bits:
            points.append((esn0_db, ber, errors))
        else:
            unpaired += 1
        if bits and ber < nsy_accept.TARGET_BER and errors >= nsy_accept.MIN_ERRORS:
            break
    at, errors = nsy_accept.crossing(points)
    return mode, stage, at, errors, rows, unpaired


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", required=True, help="Vnsy_top binary with the budget mode")
    parser.add_argument("--only", choices=("all",) + tuple(MODES), default="all")
    parser.add_argument("--stages", default=",".join(STAGES), help="comma-separated stages")
    parser.add_argument("--eq", choices=tuple(nsy_accept.EQ_SETTINGS), default="cma")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--bits", type=int, default=2000000)
    parser.add_argument("--cycles", type=int, default=1500000)
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()

    stages = [stage for stage in args.stages.split(",") if stage]
    for stage in stages:
        if stage not in STAGES:
            parser.error(f"unknown stage {stage}")
    modes = list(MODES) if args.only == "all" else [args.only]
    references = {"sp-bpsk": nsy_accept.theory_esn0(nsy_accept.TARGET_BER, nsy_accept.ber_bpsk),
                  "dp-qpsk": nsy_accept.theory_esn0(nsy_accept.TARGET_BER, nsy_accept.ber_qpsk)}
    print(f"loss budget, acceptance 1 conditions, seed {args.seed}, errors from the {nsy_accept.SETTLE_FRAMES}th frame "
          f"in SUP_TRACK ({LATE_FRAMES}th for late), EQ 0x{nsy_accept.EQ_SETTINGS[args.eq]:08x}, model chain decisions")

    jobs = [(mode, stage) for mode in modes for stage in stages]
    results = {}
    misses = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for mode, stage, at, errors, rows, unpaired in pool.map(lambda job: sweep(args, *job), jobs):
            results[(mode, stage)] = (at, errors)
            if unpaired:
                misses.append(f"{mode} {stage}: {unpaired} points not measured, the crossing spans a wider bracket")
            for row in rows:
                print(row, flush=True)

    print("loss at BER 1e-3 against theory:")
    for mode in modes:
        for stage in stages:
            at, errors = results[(mode, stage)]
            base = results.get((mode, BASE.get(stage, "none")), (None, 0))[0]
            if at is None:
                print(f"  {mode:8s} {stage:8s} not bracketed")
                misses.append(f"{mode} {stage}: BER 1e-3 not bracketed")
                continue
            loss = at - references[mode]
            change = "" if base is None or stage == "none" else f", {at - base:+.2f} dB against {BASE[stage]}"
            print(f"  {mode:8s} {stage:8s} Es/N0 {at:6.2f} dB, loss {loss:5.2f} dB{change}, "
                  f"fewest errors at a bracketing point {errors:.0f}")
            if errors < nsy_accept.MIN_ERRORS:
                misses.append(f"{mode} {stage}: fewer than {nsy_accept.MIN_ERRORS} errors at a bracketing point")
    print("misses:")
    for miss in misses:
        print(f"  {miss}")
    if not misses:
        print("  none")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
