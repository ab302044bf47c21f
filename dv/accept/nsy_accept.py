#!/usr/bin/env python3
"""Acceptance 1: SP-BPSK implementation loss at BER 1e-3, RTL and floating-point model."""

import argparse
import math
import os
import re
import subprocess
import sys

import numpy as np
from scipy.optimize import brentq
from scipy.special import erfc

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import nsy_float_rx  # noqa: E402

TARGET_BER = 1e-3
TARGET_LOSS_DB = 1.0
MIN_ERRORS = 100
# frames skipped after the first frame delivered in SUP_TRACK, so errors are counted in steady tracking
SETTLE_FRAMES = 16
SYMBOL_RATE = 2.5e9
SAMPLES_PER_SYMBOL = nsy_float_rx.CONVERTER_RATE / SYMBOL_RATE


def ber_bpsk(esn0_db):
    return 0.5 * erfc(math.sqrt(10 ** (esn0_db / 10)))


def ber_qpsk(esn0_db):
    return 0.5 * erfc(math.sqrt(10 ** (esn0_db / 10) / 2))


def theory_esn0(ber, curve):
    return brentq(lambda x: math.log10(curve(x)) - math.log10(ber), -5.0, 20.0)


def crossing(points):
    """Es/N0 where log10 BER crosses the target, between the two bracketing points."""
    points = sorted(points)
    for (x0, b0, e0), (x1, b1, e1) in zip(points, points[1:]):
        if b0 >= TARGET_BER > b1 and b0 > 0 and b1 > 0:
            t = (math.log10(TARGET_BER) - math.log10(b0)) / (math.log10(b1) - math.log10(b0))
            return x0 + t * (x1 - x0), min(e0, e1)
    return None, 0


def float_point(args, esn0_db, symbols):
    prefix = os.path.join(args.work, f"float_{esn0_db:.2f}")
    subprocess.run([args.channel, prefix, f"{esn0_db}", str(symbols), str(args.seed)], check=True,
                   stdout=subprocess.DEVNULL)
    codes = np.fromfile(prefix + ".codes", dtype=np.int8).reshape(-1, 4)
    tx = np.fromfile(prefix + ".symbols", dtype=np.int8).reshape(-1, 2).astype(int)
    sym, _ = nsy_float_rx.receive(codes, SAMPLES_PER_SYMBOL)
    errors, bits, _ = nsy_float_rx.count_errors(sym, tx[:, 0], tx[:, 1])
    for suffix in (".codes", ".symbols"):
        os.remove(prefix + suffix)
    return errors, bits


def rtl_point(args, esn0_db, max_bits, max_cycles):
    result = subprocess.run([args.rtl, "ber", str(args.seed), f"{esn0_db}", str(MIN_ERRORS), str(max_bits),
                             str(max_cycles), str(SETTLE_FRAMES)], capture_output=True, text=True)
    match = re.search(r"ber esn0_db \S+ bits (\d+) errors (\S+) zero_llrs (\d+)", result.stdout)
    if not match:
        return 0.0, 0
    return float(match.group(2)), int(match.group(1))


def sweep(name, measure, grid, misses):
    """Steps up in Es/N0 until the BER falls below the target with enough errors."""
    points = []
    print(f"{name}:")
    print("  Es/N0 dB   bits        errors    BER         theory")
    for esn0_db in grid:
        errors, bits = measure(esn0_db)
        ber = errors / bits if bits else 1.0
        print(f"  {esn0_db:8.2f}   {bits:10d}  {errors:8.1f}  {ber:10.3e}  {ber_bpsk(esn0_db):10.3e}")
        if bits == 0:
            misses.append(f"{name}: no decisions at Es/N0 {esn0_db:.2f} dB (no lock)")
            continue
        points.append((esn0_db, ber, errors))
        if ber < TARGET_BER and errors >= MIN_ERRORS:
            break
    at, errors = crossing(points)
    if at is None:
        misses.append(f"{name}: BER {TARGET_BER:g} not bracketed over {grid[0]:.1f} to {grid[-1]:.1f} dB")
        return None
    if errors < MIN_ERRORS:
        misses.append(f"{name}: fewer than {MIN_ERRORS} errors at a bracketing point ({errors:.0f})")
    return at


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", required=True, help="Vnsy_top binary with the ber mode")
    parser.add_argument("--channel", required=True, help="channel sample writer")
    parser.add_argument("--work", required=True, help="scratch folder for sample files")
    parser.add_argument("--mode", choices=("full", "short"), default="full")
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    reference = theory_esn0(TARGET_BER, ber_bpsk)
    print(f"acceptance 1, SP-BPSK 2.5 GBaud, {args.mode} mode: +50 ppm, carrier Rs/8, 300 kHz per laser, "
          f"random polarization, frame 1024")
    print(f"RTL errors counted in SUP_TRACK from the {SETTLE_FRAMES}th frame after the first frame delivered "
          f"there, until {MIN_ERRORS} errors or the bit limit")
    print(f"theory: BER {TARGET_BER:g} at Es/N0 {reference:.2f} dB (BPSK), "
          f"{theory_esn0(TARGET_BER, ber_qpsk):.2f} dB (QPSK per bit)")

    misses = []
    if args.mode == "full":
        float_symbols = 400000
        float_grid = [6.5, 7.0, 7.5, 8.0, 8.5, 9.0]
        rtl_bits, rtl_cycles = 2000000, 1500000
        rtl_grid = [7.0, 7.5, 8.0, 8.5, 9.0, 10.0, 11.0, 12.0, 13.0, 14.0, 16.0]
    else:
        float_symbols = 150000
        float_grid = [6.5, 7.5, 8.5]
        rtl_bits, rtl_cycles = 300000, 200000
        rtl_grid = [7.0, 9.0, 11.0, 13.0, 16.0]

    results = []
    at = sweep("floating-point model", lambda x: float_point(args, x, float_symbols), float_grid, misses)
    results.append(("floating-point model", at))
    at = sweep("RTL (Vnsy_top ber)", lambda x: rtl_point(args, x, rtl_bits, rtl_cycles), rtl_grid, misses)
    results.append(("RTL", at))

    print("implementation loss at BER 1e-3 against theory:")
    for name, at in results:
        if at is None:
            print(f"  {name:22s} not measured")
            continue
        loss = at - reference
        verdict = "met" if loss <= TARGET_LOSS_DB else "MISS"
        print(f"  {name:22s} Es/N0 {at:6.2f} dB, loss {loss:5.2f} dB, target {TARGET_LOSS_DB:.1f} dB: {verdict}")
        if loss > TARGET_LOSS_DB:
            misses.append(f"{name}: loss {loss:.2f} dB exceeds {TARGET_LOSS_DB:.1f} dB")

    print("misses:")
    for miss in misses:
        print(f"  {miss}")
    if not misses:
        print("  none")
    passed = sum(1 for _, at in results if at is not None and at - reference <= TARGET_LOSS_DB)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
