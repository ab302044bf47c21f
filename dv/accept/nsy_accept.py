#!/usr/bin/env python3
"""Acceptance 1 (implementation loss at BER 1e-3, SP-BPSK and DP-QPSK) and acceptance 2 (fade recovery)."""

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
TARGET_LOSS_DP_QPSK_DB = 1.5
MIN_ERRORS = 100
# acceptance 2: 10 dB fades from 3 dB above the BER 1e-3 point
FADE_MARGIN_DB = 3.0
FADE_LENGTHS_US = (20.0, 200.0)
RECOVERY_SYMBOLS = 8192
PILOT_SPACING = 64
# frames skipped after the first frame delivered in SUP_TRACK, so errors are counted in steady tracking
SETTLE_FRAMES = 16
SYMBOL_RATE = 2.5e9
# EQ register at start: the reset value (DD-LMS tracking) or the same with DD_LMS clear
EQ_RESET = 0x10070005
EQ_DD_LMS = 1 << 28
EQ_SETTINGS = {"cma": EQ_RESET & ~EQ_DD_LMS, "dd": EQ_RESET}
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


def run_rtl(args, command, line, name):
    """Runs the harness with the EQ setting, None when the register read back differs from it."""
    environment = dict(os.environ, NSY_CHAIN_EQ=f"0x{EQ_SETTINGS[args.eq]:08x}")
    result = subprocess.run(command, capture_output=True, text=True, env=environment)
    setting = re.search(line + r" eq (0x[0-9a-f]+) dd_lms (\d)", result.stdout)
    if not setting or int(setting.group(1), 16) != EQ_SETTINGS[args.eq]:
        seen = setting.group(1) if setting else "nothing"
        args.eq_mismatches.append(f"{name}: EQ read back {seen}")
        return None
    return result


def rtl_point(args, esn0_db, max_bits, max_cycles, mode=None):
    command = [args.rtl, "ber", str(args.seed), f"{esn0_db}", str(MIN_ERRORS), str(max_bits), str(max_cycles),
               str(SETTLE_FRAMES)]
    if mode:
        command.append(mode)
    result = run_rtl(args, command, "ber", f"Es/N0 {esn0_db:.2f} dB")
    if result is None:
        return 0.0, 0
    match = re.search(r"ber esn0_db \S+ bits (\d+) errors (\S+) zero_llrs (\d+)", result.stdout)
    if not match:
        return 0.0, 0
    return float(match.group(2)), int(match.group(1))


def sweep(name, measure, grid, misses, curve=ber_bpsk):
    """Steps up in Es/N0 until the BER falls below the target with enough errors."""
    points = []
    print(f"{name}:")
    print("  Es/N0 dB   bits        errors    BER         theory")
    for esn0_db in grid:
        errors, bits = measure(esn0_db)
        ber = errors / bits if bits else 1.0
        print(f"  {esn0_db:8.2f}   {bits:10d}  {errors:8.1f}  {ber:10.3e}  {curve(esn0_db):10.3e}")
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


def loss_rows(title, results, reference, target, misses):
    print(f"{title}:")
    passed = 0
    for name, at in results:
        if at is None:
            print(f"  {name:22s} not measured")
            continue
        loss = at - reference
        verdict = "met" if loss <= target else "MISS"
        print(f"  {name:22s} Es/N0 {at:6.2f} dB, loss {loss:5.2f} dB, target {target:.1f} dB: {verdict}")
        if loss > target:
            misses.append(f"{name}: loss {loss:.2f} dB exceeds {target:.1f} dB")
        else:
            passed += 1
    return passed


def fade_point(args, length_us, esn0_db, misses):
    """One 10 dB fade through the RTL, from the accept-fade line of the harness."""
    name = f"fade of {length_us:.0f} us"
    result = run_rtl(args, [args.rtl, "accept-fade", str(args.seed), f"{length_us}", f"{esn0_db}"], "accept-fade",
                     name)
    if result is None:
        return False
    match = re.search(r"accept-fade length_us \S+ esn0_db \S+ recovery_symbols (-?\d+) ber_after (\S+) "
                      r"llrs_after (\d+) misframed (\d+) frame_errors (\d+) stream_errors (\d+)", result.stdout)
    if not match:
        for line in result.stdout.splitlines():
            if line.startswith("FAIL"):
                print(f"    {line}")
        misses.append(f"{name}: no result line from the harness (exit {result.returncode})")
        return False
    recovery = int(match.group(1))
    ber_after = float(match.group(2))
    llrs_after = int(match.group(3))
    misframed = int(match.group(4))
    frame_errors = int(match.group(5))
    stream_errors = int(match.group(6))
    limit = RECOVERY_SYMBOLS + PILOT_SPACING
    shown = f"{recovery} symbols" if recovery >= 0 else "not recovered"
    print(f"  {length_us:6.0f} us   recovery {shown:>16s} (limit {limit}), BER {ber_after:9.3e} over {llrs_after} LLRs "
          f"from {limit} symbols after the fade, {misframed} misframed codewords, {frame_errors} numbering errors")
    ok = True
    if recovery < 0 or recovery > limit:
        misses.append(f"{name}: BER not below 1e-2 within {limit} symbols after the fade ({shown})")
        ok = False
    if llrs_after < 4096 or ber_after >= 1e-2:
        misses.append(f"{name}: BER {ber_after:.3e} over {llrs_after} LLRs from {limit} symbols after the fade")
        ok = False
    if misframed or frame_errors or stream_errors:
        misses.append(f"{name}: {misframed} misframed codewords, {frame_errors} numbering errors, "
                      f"{stream_errors} stream errors")
        ok = False
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", required=True, help="Vnsy_top binary with the ber and accept-fade modes")
    parser.add_argument("--channel", required=True, help="channel sample writer")
    parser.add_argument("--work", required=True, help="scratch folder for sample files")
    parser.add_argument("--mode", choices=("full", "short"), default="full")
    parser.add_argument("--only", choices=("all", "sp-bpsk", "dp-qpsk", "fade"), default="all",
                        help="run one part, the fade part alone measuring its BER 1e-3 point on the RTL first")
    parser.add_argument("--nominal-db", type=float, default=None,
                        help="Es/N0 of the BER 1e-3 point for the fades instead of the one measured on the RTL")
    parser.add_argument("--eq", choices=tuple(EQ_SETTINGS), default="dd",
                        help="equalizer tracking setting of the RTL runs, dd (EQ reset value) or cma (EQ.DD_LMS clear)")
    parser.add_argument("--seed", type=int, default=21)
    args = parser.parse_args()
    args.eq_mismatches = []
    os.makedirs(args.work, exist_ok=True)

    reference = theory_esn0(TARGET_BER, ber_bpsk)
    reference_qpsk = theory_esn0(TARGET_BER, ber_qpsk)
    print(f"acceptance, {args.mode} mode, 2.5 GBaud, +50 ppm, 300 kHz per laser, random polarization, frame 1024")
    print(f"RTL errors counted in SUP_TRACK from the {SETTLE_FRAMES}th frame after the first frame delivered "
          f"there, until {MIN_ERRORS} errors or the bit limit")
    tracking = "DD-LMS" if args.eq == "dd" else "CMA"
    print(f"RTL equalizer tracking {tracking}, EQ 0x{EQ_SETTINGS[args.eq]:08x} written at start and read back")
    print(f"theory: BER {TARGET_BER:g} at Es/N0 {reference:.2f} dB (BPSK), {reference_qpsk:.2f} dB (QPSK per bit)")

    if args.mode == "full":
        float_symbols = 400000
        float_grid = [6.5, 7.0, 7.5, 8.0, 8.5, 9.0]
        rtl_bits, rtl_cycles = 2000000, 1500000
        rtl_grid = [6.5, 7.0, 7.5, 8.0, 8.5, 9.0, 10.0, 11.0, 12.0, 13.0, 14.0, 16.0]
        qpsk_grid = [10.0, 10.5, 11.0, 11.5, 12.0, 13.0, 14.0, 16.0]
    else:
        float_symbols = 150000
        float_grid = [6.5, 7.5, 8.5]
        rtl_bits, rtl_cycles = 300000, 200000
        rtl_grid = [7.0, 9.0, 11.0, 13.0, 16.0]
        qpsk_grid = [10.0, 12.0, 14.0, 16.0]

    misses = []
    checks = 0
    passed = 0
    rtl_at = None
    if args.only in ("all", "sp-bpsk"):
        print("acceptance 1, SP-BPSK, carrier Rs/8 (half the BPSK estimator range)")
        results = []
        at = sweep("floating-point model", lambda x: float_point(args, x, float_symbols), float_grid, misses)
        results.append(("floating-point model", at))
        rtl_at = sweep("RTL (Vnsy_top ber)", lambda x: rtl_point(args, x, rtl_bits, rtl_cycles), rtl_grid, misses)
        results.append(("RTL", rtl_at))
        passed += loss_rows("implementation loss at BER 1e-3 against theory, SP-BPSK", results, reference,
                            TARGET_LOSS_DB, misses)
        checks += len(results)

    if args.only in ("all", "dp-qpsk"):
        # the floating-point chain combines the polarizations for SP-BPSK only
        print("acceptance 1, DP-QPSK, carrier Rs/16 (half the QPSK estimator range), RTL only")
        at = sweep("RTL (Vnsy_top ber dp-qpsk)",
                   lambda x: rtl_point(args, x, 2 * rtl_bits, rtl_cycles, "dp-qpsk"), qpsk_grid, misses,
                   curve=ber_qpsk)
        passed += loss_rows("implementation loss at BER 1e-3 against theory, DP-QPSK", [("RTL", at)],
                            reference_qpsk, TARGET_LOSS_DP_QPSK_DB, misses)
        checks += 1

    if args.only == "fade" and args.nominal_db is None:
        print("BER 1e-3 point of the RTL for the fade level, SP-BPSK as in acceptance 1")
        rtl_at = sweep("RTL (Vnsy_top ber)", lambda x: rtl_point(args, x, rtl_bits, rtl_cycles), rtl_grid, misses)
        if rtl_at is not None:
            print(f"  BER 1e-3 at Es/N0 {rtl_at:.2f} dB, loss {rtl_at - reference:.2f} dB against theory")

    if args.only in ("all", "fade"):
        if args.nominal_db is not None:
            nominal = args.nominal_db + FADE_MARGIN_DB
            source = f"{args.nominal_db:.2f} dB given"
        elif rtl_at is not None:
            nominal = rtl_at + FADE_MARGIN_DB
            source = f"{rtl_at:.2f} dB measured on the RTL above"
        else:
            nominal = reference + TARGET_LOSS_DB + FADE_MARGIN_DB
            source = f"{reference + TARGET_LOSS_DB:.2f} dB from theory and the loss target"
            misses.append("fades: BER 1e-3 point of the RTL not measured, the nominal level is taken from the "
                          "loss target")
        print(f"acceptance 2, SP-BPSK, pilots at {PILOT_SPACING}, 10 dB fades from Es/N0 {nominal:.2f} dB "
              f"(BER 1e-3 point {source}, plus {FADE_MARGIN_DB:.0f} dB)")
        for length_us in FADE_LENGTHS_US:
            passed += fade_point(args, length_us, nominal, misses)
            checks += 1

    for mismatch in args.eq_mismatches:
        misses.append(f"EQ setting {tracking} not in place, {mismatch}")

    print("misses:")
    for miss in misses:
        print(f"  {miss}")
    if not misses:
        print("  none")
    print(f"{passed} passed, {checks - passed} failed")
    return 0 if passed == checks and not misses else 1


if __name__ == "__main__":
    sys.exit(main())
