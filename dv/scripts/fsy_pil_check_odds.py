#!/usr/bin/env python3
"""Exact odds of the pilot alignment check of nsy_fsy, by enumeration of its sign sums."""

import argparse
from fractions import Fraction
from math import comb

PILOTS = 8


def sum_odds(count, error):
    """Distribution of a sum of count products, each -1 with probability error."""
    return {count - 2 * k: comb(count, k) * error**k * (1 - error) ** (count - k) for k in range(count + 1)}


def metric_odds(first, error, qpsk, split):
    """Distribution of the metric at one offset with first pilots in part A."""
    part_a = sum_odds(first, error)
    part_b = sum_odds(PILOTS - first, error)
    component = {}
    for a, odds_a in part_a.items():
        for b, odds_b in part_b.items():
            value = abs(a) + abs(b) if split else abs(a + b)
            component[value] = component.get(value, 0) + odds_a * odds_b
    if not qpsk:
        return component
    metric = {}
    for re, odds_re in component.items():
        for im, odds_im in component.items():
            metric[re + im] = metric.get(re + im, 0) + odds_re * odds_im
    return metric


def step_odds(true_offset, random, threshold, shifted):
    """Chance of a step. Without a shift the true metric is at offset 0, with one at -1."""
    total = Fraction(0)
    for m_true, odds_true in true_offset.items():
        for m_a, odds_a in random.items():
            for m_b, odds_b in random.items():
                odds = odds_true * odds_a * odds_b
                if shifted:
                    # true pilots at -1, which wins a tie against +1
                    if m_true >= m_b and m_true > m_a and m_true >= threshold:
                        total += odds
                elif max(m_a, m_b) > m_true and max(m_a, m_b) >= threshold:
                    total += odds
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--error", type=float, default=0.01, help="pilot sign error rate at the true offset")
    args = parser.parse_args()
    error = Fraction(args.error).limit_denominator(10**6)
    half = Fraction(1, 2)
    rules = (
        ("BPSK split", False, True, 8),
        ("QPSK split", True, True, 14),
        ("BPSK single", False, False, 6),
        ("QPSK single", True, False, 12),
    )
    print(f"{'rule':12} {'A/B':>4} {'threshold':>9} {'reach':>8} {'noise':>8} "
          f"{'wrong':>9} {'found':>8}   (error rate {float(error):g})")
    for name, qpsk, split, threshold in rules:
        for first in range(1, 7):
            random = metric_odds(first, half, qpsk, split)
            true = metric_odds(first, error, qpsk, split)
            reach = sum(odds for value, odds in random.items() if value >= threshold)
            noise = step_odds(random, random, threshold, False)
            wrong = step_odds(true, random, threshold, False)
            found = step_odds(true, random, threshold, True)
            print(f"{name:12} {first}/{PILOTS - first:<2} {threshold:>9} {float(reach):8.4f} "
                  f"{float(noise):8.4f} {float(wrong):9.2e} {float(found):8.4f}")


if __name__ == "__main__":
    main()
