#!/usr/bin/env python3
"""Linear window-rate model of the nsy_cfe loop, used to choose the gear gains.

Usage: loop_gains.py [--latency N] [--holdover] [--estimators] [--windows]

Each window of W beats measures the mean residual frequency of its beats,
the smoother, rate and update follow the nsy_cfe chapter without rounding,
and the update reaches the beat that is the loop latency after the window's
last beat.
"""
import argparse

import numpy as np


def run(kf, kr, latency, window=32, lpf=1, beats=8000, offset=1 / 16, rate=0.0, noise=0.0, seed=1):
    rng = np.random.default_rng(seed)
    update = np.zeros(beats + latency + window)
    smooth = 0.0
    drift = 0.0
    freq = 0.0
    error = np.zeros(beats)
    for beat in range(beats):
        freq += update[beat]
        error[beat] = offset + rate * 8 * beat - freq
        if beat % window == window - 1:
            estimate = error[beat - window + 1:beat + 1].mean() + noise * rng.standard_normal()
            smooth += (estimate - smooth) / 2**lpf
            drift += smooth / 2**kr
            update[beat + latency] += smooth / 2**kf + drift
    return error


def held_rates(kf, kr, latency, noise, window=32, lpf=1, beats=400000, seed=1):
    """Standard deviations of the rate r and of the held rate h in steady noise."""
    rng = np.random.default_rng(seed)
    update = np.zeros(beats + latency + window)
    smooth = drift = held = freq = 0.0
    count = 0
    drifts = []
    helds = []
    for beat in range(beats):
        freq += update[beat]
        if beat % window == window - 1:
            estimate = -freq + noise * rng.standard_normal()
            smooth += (estimate - smooth) / 2**lpf
            drift += smooth / 2**kr
            update[beat + latency] += smooth / 2**kf + drift
            count = min(count + 1, 256)
            held += (drift - held) / 2**int(np.log2(count))
            drifts.append(drift)
            helds.append(held)
    return np.std(drifts[300:]), np.std(helds[300:])


def rail_or(value):
    """Ones' complement magnitudes of the two rails ORed, as the unit compares the sums."""
    rails = [int(np.floor(value.real)), int(np.floor(value.imag))]
    magnitude = 0
    for rail in rails:
        magnitude |= ~rail if rail < 0 else rail
    return magnitude


def estimator_spread(offset, esn0_db=12.0, symbol_rate=2.5e9, linewidth=600e3, windows_beats=32, trials=1500,
                     order=4, seed=2):
    """Standard deviations of the coarse (lag 1), combined (lag 8) and selected SP estimates, cycles per symbol.

    The selected estimate takes the combined value only when the fine sum keeps at least half the
    magnitude of the coarse one. Errors are against the mean frequency of the window, laser walk included.
    """
    rng = np.random.default_rng(seed)
    symbols = 8 * windows_beats
    sigma = np.sqrt(0.5 / 10**(esn0_db / 10))
    walk = np.sqrt(2 * np.pi * linewidth / symbol_rate)
    period = 1 / (8 * order)
    errors = {"coarse": [], "combined": [], "selected": []}
    for _ in range(trials):
        data = (rng.integers(0, 2, symbols) * 2 - 1 + 1j * (rng.integers(0, 2, symbols) * 2 - 1)) / np.sqrt(2)
        phase = np.cumsum(walk * rng.standard_normal(symbols)) + 2 * np.pi * offset * np.arange(symbols)
        z = data * np.exp(1j * phase) + sigma * (rng.standard_normal(symbols) + 1j * rng.standard_normal(symbols))
        power = 4096 * z**order
        truth = (phase[-1] - phase[0]) / (symbols - 1) / (2 * np.pi)
        coarse_sum = np.sum(power[1:] * np.conj(power[:-1])) / 256
        fine_sum = np.sum(power[8:] * np.conj(power[:-8])) / 256
        coarse = np.angle(coarse_sum) / (2 * np.pi * order)
        fine = np.angle(fine_sum) / (2 * np.pi * order * 8)
        combined = coarse + (fine - coarse + period / 2) % period - period / 2
        selected = combined if rail_or(fine_sum) >= rail_or(coarse_sum) >> 1 else coarse
        for name, value in (("coarse", coarse), ("combined", combined), ("selected", selected)):
            errors[name].append((value - truth + 0.5 / order) % (1 / order) - 0.5 / order)
    return tuple(np.std(errors[name]) for name in ("coarse", "combined", "selected"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--latency", type=int, default=23)
    parser.add_argument("--holdover", action="store_true")
    parser.add_argument("--estimators", action="store_true")
    parser.add_argument("--windows", action="store_true")
    args = parser.parse_args()
    if args.windows:
        print("reset shifts with the window offset of the unit, acquisition from Rs/16, l = 1")
        print("   W  gear         kf kr  settle  overshoot")
        for log2 in range(2, 8):
            offset = max(5 - log2, 0)
            for gear, (kf, kr) in (("acquisition", (2, 6)), ("tracking", (4, 9))):
                kf_used = min(kf + offset, 31)
                kr_used = min(kr + 2 * offset, 30)
                step = run(kf_used, kr_used, args.latency, window=2**log2, beats=20000)
                outside = np.flatnonzero(np.abs(step) > 1e-4)
                settle = outside[-1] + 1 if len(outside) else 0
                print("%4d  %-11s  %2d %2d  %6d  %8.2f" % (2**log2, gear, kf_used, kr_used, settle,
                                                          -step.min() / (1 / 16)))
        return
    if args.estimators:
        print("SP-QPSK, 600 kHz combined linewidth, rms error in cycles per symbol against the window mean")
        print("Es/N0   W   MBaud    offset    coarse    combined  selected")
        for esn0_db, window, rate, offset in ((12.0, 32, 2.5e9, 0.0), (12.0, 32, 2.5e9, 0.03), (12.0, 32, 2.5e9, 0.1),
                                              (12.0, 32, 450e6, 0.01), (12.0, 32, 112.5e6, 0.01),
                                              (12.0, 32, 28.125e6, 0.01), (9.8, 32, 2.5e9, 0.01),
                                              (9.8, 32, 112.5e6, 0.01), (9.8, 16, 2.5e9, 0.01),
                                              (9.8, 8, 2.5e9, 0.01),
                                              (9.8, 4, 2.5e9, 0.01)):
            coarse, combined, selected = estimator_spread(offset, esn0_db, rate, windows_beats=window, trials=800)
            print("%4.1f  %3d  %7.2f  %6.3f   %8.2e  %8.2e  %8.2e" % (esn0_db, window, rate / 1e6, offset, coarse,
                                                                   combined, selected))
        return
    if args.holdover:
        print("kf kr  rate_std   held_std   walk_195_rate  walk_195_held")
        for kf, kr in ((2, 6), (4, 9)):
            rate, held = held_rates(kf, kr, args.latency, 1.2e-3)
            print("%2d %2d  %8.2e   %8.2e   %12.2e  %12.2e" % (kf, kr, rate, held, 195 * rate, 195 * held))
        return
    print("kf kr  settle  overshoot  noise_rms  ramp_peak")
    for kf, kr in ((1, 5), (1, 6), (2, 5), (2, 6), (2, 7), (3, 7), (3, 8), (4, 8), (4, 9), (5, 10)):
        step = run(kf, kr, args.latency)
        outside = np.flatnonzero(np.abs(step) > 1e-4)
        settle = outside[-1] + 1 if len(outside) else 0
        overshoot = -step.min() / (1 / 16)
        noisy = run(kf, kr, args.latency, offset=0.0, noise=1e-3, beats=40000)
        ramp = run(kf, kr, args.latency, offset=0.0, rate=2.5e-7, beats=40000)
        print("%2d %2d  %6d  %8.2f  %9.2e  %9.2e" % (kf, kr, settle, overshoot, noisy[4000:].std(),
                                                      np.abs(ramp).max()))


if __name__ == "__main__":
    main()
