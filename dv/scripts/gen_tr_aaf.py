#!/usr/bin/env python3
"""Generate the anti-alias filter table of nsy_tr.

Writes rtl/nsy_tr_aaf_pkg.sv, the 9-tap symmetric low-pass of each band of
input samples per symbol. Each band is a weighted least-squares fit that
passes the RRC spectrum (roll-off 0.25) at the lowest rate of the band and
stops the part of the spectrum that the T/2 resampling folds onto the signal
band at its highest rate. Every coefficient is written in canonical signed
digits, and the package lists the shifted terms that the RTL adds in place of
the products. Uses only the Python standard library.

    gen_tr_aaf.py [--out DIR] [--report]
"""

import argparse
import itertools
import math
import os
import sys

HALF = 4
SHIFT = 8
SMP_MAX = 511
SCALE = 1 << SHIFT
ROLLOFF = 0.25
PPM_MARGIN = 1.0002
GRID = 400
STOP_WEIGHT = 1.0

# every band must meet these over its own edges
MIN_REJECTION_DB = 20.0
PASS_LOW_DB = -0.7
PASS_HIGH_DB = 0.3

# samples per symbol at the lower edge of each band, band 0 passes the input unchanged
BAND_EDGES = [2.0, 2.6, 3.1, 3.55]
SPS_MAX = 4.0

def band_limits(index):
    low = BAND_EDGES[index]
    high = BAND_EDGES[index + 1] if index + 1 < len(BAND_EDGES) else SPS_MAX
    return low, high


def pass_edge(low):
    return (1.0 + ROLLOFF) / 2.0 / low


def stop_edge(high):
    # noise at (1 + rolloff) / 2 of the symbol rate below 2 Rs lands on the signal band
    return (2.0 - (1.0 + ROLLOFF) / 2.0) / (high * PPM_MARGIN)


def basis(freq):
    return [1.0] + [2.0 * math.cos(2.0 * math.pi * freq * k) for k in range(1, HALF + 1)]


def digits(value):
    """Canonical signed-digit form as (shift, negative) pairs, highest first."""
    terms = []
    magnitude = abs(value)
    shift = 0
    while magnitude:
        if magnitude & 1:
            digit = 2 - (magnitude & 3)
            terms.append((shift, (digit < 0) != (value < 0)))
            magnitude -= digit
        magnitude >>= 1
        shift += 1
    return terms[::-1]


def normal_equations(fpass, fstop):
    size = HALF + 1
    matrix = [[0.0] * size for _ in range(size)]
    vector = [0.0] * size
    for i in range(GRID + 1):
        values = basis(fpass * i / GRID)
        for r in range(size):
            vector[r] += values[r]
            for c in range(size):
                matrix[r][c] += values[r] * values[c]
        values = basis(fstop + (0.5 - fstop) * i / GRID)
        for r in range(size):
            for c in range(size):
                matrix[r][c] += STOP_WEIGHT * values[r] * values[c]
    return matrix, vector


def response(coef, freq):
    return sum(c * v for c, v in zip(coef, basis(freq))) / SCALE


def figures(coef, index):
    low, high = band_limits(index)
    fpass, fstop = pass_edge(low), stop_edge(high)
    gains = [response(coef, fpass * i / 200) for i in range(201)]
    stop = [abs(response(coef, fstop + (0.5 - fstop) * i / 200)) for i in range(201)]
    if min(gains) <= 0.0:
        return fpass, fstop, -math.inf, math.inf, 0.0
    low_db = 20.0 * math.log10(min(gains))
    high_db = 20.0 * math.log10(max(gains))
    return fpass, fstop, low_db, high_db, -20.0 * math.log10(max(stop))


def solve(matrix, vector):
    size = len(vector)
    rows = [matrix[r][:] + [vector[r]] for r in range(size)]
    for col in range(size):
        pivot = max(range(col, size), key=lambda r: abs(rows[r][col]))
        rows[col], rows[pivot] = rows[pivot], rows[col]
        for r in range(size):
            if r != col:
                factor = rows[r][col] / rows[col][col]
                for k in range(col, size + 1):
                    rows[r][k] -= factor * rows[col][k]
    return [rows[r][size] / rows[r][r] for r in range(size)]


def design(index):
    low, high = band_limits(index)
    taps = solve(*normal_equations(pass_edge(low), stop_edge(high)))
    coef = [round(t * SCALE) for t in taps]
    # unity DC gain: centre + 2 * sum of the others = SCALE
    coef[0] = SCALE - 2 * sum(coef[1:])
    _, _, low_db, high_db, rejection = figures(coef, index)
    if low_db < PASS_LOW_DB or high_db > PASS_HIGH_DB or rejection < MIN_REJECTION_DB:
        sys.exit(f"band {index} misses the passband or rejection limits")
    return coef


def table():
    coefs = [[SCALE] + [0] * HALF]
    for index in range(1, len(BAND_EDGES)):
        coefs.append(design(index))
    return coefs


def term_slots(coefs):
    """Place the terms of every band on the slots of each tap.

    The digits of one tap go to the same slots in every band where they can,
    so that a slot selects among as few shifts as possible.
    """
    slots = []
    for k in range(HALF + 1):
        per_band = [digits(coef[k]) for coef in coefs]
        width = max(len(terms) for terms in per_band)
        best = None
        options = []
        for terms in per_band:
            padded = terms + [None] * (width - len(terms))
            options.append(sorted(set(itertools.permutations(padded)), key=str))
        for pick in itertools.product(*options):
            cost = sum(len({p[j] for p in pick} - {None}) for j in range(width))
            if best is None or cost < best[0]:
                best = (cost, pick)
        for j in range(width):
            slots.append((k, [pick[j] for pick in best[1]]))
    return slots


def step_threshold(sps):
    return round(2**32 / sps)


def package(coefs, slots):
    shift_w = max(t[0] for _, terms in slots for t in terms if t is not None).bit_length()
    peak = max((SMP_MAX * (c[0] + 2 * sum(abs(v) for v in c[1:])) for c in coefs))
    sum_w = (peak + SCALE).bit_length() + 1
    lines = [
        "// generated by dv/scripts/gen_tr_aaf.py, do not edit",
        "package nsy_tr_aaf_pkg;",
        "",
        f"  localparam int unsigned AAF_BANDS = {len(coefs)};",
        f"  localparam int unsigned AAF_HALF = {HALF};",
        f"  localparam int unsigned AAF_SHIFT = {SHIFT};",
        f"  localparam int unsigned AAF_TERMS = {len(slots)};",
        f"  localparam int unsigned AAF_TERM_SHIFT_W = {shift_w};",
        f"  localparam int unsigned AAF_SUM_W = {sum_w};",
        "",
        "  // band b is taken while step_nominal <= AAF_STEP_EDGE[b - 1]",
        "  localparam logic [31:0] AAF_STEP_EDGE[AAF_BANDS-1] = '{",
    ]
    edges = [f"      32'd{step_threshold(sps)}" for sps in BAND_EDGES[1:]]
    lines.append(",\n".join(edges))
    lines.append("  };")
    lines.append("")
    lines.append("  typedef struct packed {")
    lines.append("    logic on;")
    lines.append("    logic negative;")
    lines.append("    logic [AAF_TERM_SHIFT_W-1:0] shift;")
    lines.append("  } aaf_term_t;")
    lines.append("")
    lines.append("  // tap distance of every term")
    taps = ", ".join(str(k) for k, _ in slots)
    lines.append(f"  localparam int unsigned AAF_TERM_TAP[AAF_TERMS] = '{{{taps}}};")
    lines.append("")
    for index, coef in enumerate(coefs):
        lines.append(f"  // band {index}: " + ", ".join(str(c) for c in coef))
    lines.append("  localparam aaf_term_t AAF_TERM[AAF_BANDS][AAF_TERMS] = '{")
    rows = []
    for index in range(len(coefs)):
        words = []
        for _, terms in slots:
            term = terms[index]
            if term is None:
                words.append("          '{1'b0, 1'b0, 0}")
            else:
                words.append(f"          '{{1'b1, 1'b{int(term[1])}, {term[0]}}}")
        rows.append("      '{\n" + ",\n".join(words) + "\n      }")
    lines.append(",\n".join(rows))
    lines.append("  };")
    lines.append("")
    # -m is formed as ~m + 1, and the ones of every negative term join the rounding
    lines.append("  // rounding plus one for every negative term")
    bias = []
    for index in range(len(coefs)):
        negatives = sum(1 for _, terms in slots if terms[index] is not None and terms[index][1])
        bias.append(str((1 << (SHIFT - 1)) + negatives))
    lines.append(f"  localparam int unsigned AAF_BIAS[AAF_BANDS] = '{{{', '.join(bias)}}};")
    lines.append("")
    lines.append("endpackage")
    return "\n".join(lines) + "\n"


def check(coefs, slots):
    limit = 1 << (SHIFT - 1)
    for index, coef in enumerate(coefs):
        if coef[0] + 2 * sum(coef[1:]) != SCALE or any(not -limit <= c < limit for c in coef[1:]):
            sys.exit("filter table out of range")
        for k in range(HALF + 1):
            value = 0
            for tap, terms in slots:
                term = terms[index]
                if tap == k and term is not None:
                    value += -(1 << term[0]) if term[1] else 1 << term[0]
            if value != coef[k]:
                sys.exit(f"terms of band {index} tap {k} do not add up to {coef[k]}")


def report(coefs, slots):
    print(f"{len(slots)} terms per output sample, taps {[k for k, _ in slots]}")
    for index, coef in enumerate(coefs):
        low, high = band_limits(index)
        print(f"band {index}: {low:.2f} to {high:.2f} samples per symbol, coef {coef} / {SCALE}")
        if index == 0:
            continue
        fpass, fstop, low_db, high_db, rejection = figures(coef, index)
        print(f"  passband 0 to {fpass:.4f}: {low_db:+.3f} to {high_db:+.3f} dB")
        print(f"  stopband {fstop:.4f} to 0.5: {rejection:.1f} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "..", "rtl"))
    parser.add_argument("--report", action="store_true", help="print the filter figures")
    args = parser.parse_args()

    coefs = table()
    slots = term_slots(coefs)
    check(coefs, slots)

    with open(os.path.join(args.out, "nsy_tr_aaf_pkg.sv"), "w") as handle:
        handle.write(package(coefs, slots))
    if args.report:
        report(coefs, slots)


if __name__ == "__main__":
    main()
