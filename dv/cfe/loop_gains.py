#!/usr/bin/env python3
"""Linear window-rate model of the nsy_cfe loop, used to choose the gear gains.

Usage: loop_gains.py [--latency N] [--holdover] [--estimators]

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


def estimator_spread(offset, esn0_db=12.0, walk=0.0388, symbols=256, trials=1500, order=4, seed=2):
    """Standard deviations of the coarse (lag 1) and combined (lag 8) SP estimates, cycles per symbol."""
    rng = np.random.default_rng(seed)
    sigma = np.sqrt(0.5 / 10**(esn0_db / 10))
    period = 1 / (8 * order)
    coarse_errors = []
    fine_errors = []
    for _ in range(trials):
        data = (rng.integers(0, 2, symbols) * 2 - 1 + 1j * (rng.integers(0, 2, symbols) * 2 - 1)) / np.sqrt(2)
        phase = np.cumsum(walk * rng.standard_normal(symbols)) + 2 * np.pi * offset * np.arange(symbols)
        z = data * np.exp(1j * phase) + sigma * (rng.standard_normal(symbols) + 1j * rng.standard_normal(symbols))
        power = z**order
        truth = (phase[-1] - phase[0]) / (symbols - 1) / (2 * np.pi)
        coarse = np.angle(np.sum(power[1:] * np.conj(power[:-1]))) / (2 * np.pi * order)
        fine = np.angle(np.sum(power[8:] * np.conj(power[:-8]))) / (2 * np.pi * order * 8)
        combined = coarse + (fine - coarse + period / 2) % period - period / 2
        coarse_errors.append((coarse - truth + 0.5 / order) % (1 / order) - 0.5 / order)
        fine_errors.append((combined - truth + 0.5 / order) % (1 / order) - 0.5 / order)
    return np.std(coarse_errors), np.std(fine_errors)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--latency", type=int, default=23)
    parser.add_argument("--holdover", action="store_true")
    parser.add_argument("--estimators", action="store_true")
    args = parser.parse_args()
    if args.estimators:
        print("SP-QPSK, Es/N0 12 dB, laser walk 0.0388 rad per symbol, 256 symbols per window")
        print("offset    coarse_std  combined_std")
        for offset in (0.0, 0.005, 0.0156, 0.03, 0.0625, 0.1):
            coarse, fine = estimator_spread(offset)
            print("%7.4f   %9.2e   %11.2e" % (offset, coarse, fine))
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
