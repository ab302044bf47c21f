#!/usr/bin/env python3
"""nsy_eq input and output SNR of one SP-BPSK chain run, from the NSY_CHAIN_DUMP files.

    nsy_eq_stage_snr.py PREFIX [--block 4096] [--float] [--symbol INDEX ...]
"""

import argparse
import os
import sys

import numpy as np

TAPS = 7
FRAME_LEN = 1024
PAYLOAD = 3
HALF_WINDOW = 16
ERASED_FRAME = 0xFFFFFFFF


def read_dump(prefix):
    beats = {"tr": [], "eq": [], "cfe": [], "fsy": []}
    taps = []
    offset = None
    with open(prefix + ".beats") as dump:
        for line in dump:
            fields = line.split()
            if fields[0] == "offset":
                offset = int(fields[1])
                continue
            if fields[0] == "taps":
                values = np.array([int(v) for v in fields[2:]], dtype=float)
                taps.append((int(fields[1]), (values[0::2] + 1j * values[1::2]) / 2.0**21))
                continue
            extra = 3 if fields[0] == "fsy" else 1
            values = np.array([int(v) for v in fields[4 + extra:]], dtype=float)
            beats[fields[0]].append({"cycle": int(fields[1]), "state": int(fields[2]), "tag": int(fields[3]),
                                     "extra": fields[4:4 + extra], "x": values[0::2] + 1j * values[1::2]})
    if offset is None:
        sys.exit("the dump has no offset line, the run ended before finish_dump")
    symbols = np.fromfile(prefix + ".symbols", dtype=np.int8).reshape(-1, 2).astype(int)
    return beats, taps, offset, symbols


def data_aided(values, signs):
    """Symbols times their data, turned by the phase of the 32 neighbours around each."""
    z = values * signs
    reference = np.convolve(z, np.ones(2 * HALF_WINDOW + 1), mode="same") - z
    return z * np.conj(reference / np.maximum(np.abs(reference), 1e-9))


def snr_db(y):
    level = y.real.mean()
    return 10.0 * np.log10(level * level / np.mean(np.abs(y - level) ** 2)), level


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("prefix")
    parser.add_argument("--block", type=int, default=4096)
    parser.add_argument("--float", action="store_true", help="score the NumPy receiver on the same codes")
    parser.add_argument("--symbol", type=int, nargs="*", default=[], help="transmitted symbol indices to show")
    args = parser.parse_args()
    beats, taps, offset, symbols = read_dump(args.prefix)
    sign = symbols[:, 0].astype(float)

    # transmitted index of lane 0 of every tagged beat, from the nsy_fsy frame position
    first = {}
    decisions = []
    for beat in beats["fsy"]:
        fnum, pos, erase = (int(v) for v in beat["extra"])
        if fnum == ERASED_FRAME:
            continue
        first[beat["tag"]] = (fnum + offset) * FRAME_LEN + pos
        for lane in range(8):
            index = first[beat["tag"]] + lane
            if 0 <= index < len(sign) and symbols[index, 1] == PAYLOAD and not (erase >> lane) & 1:
                wrong = (beat["x"][lane].real >= 0) != (sign[index] > 0)
                decisions.append((index, wrong, beat["cycle"], beat["state"], lane))

    # frames decided before nsy_fsy resolved the sign are mostly wrong, and scoring starts after them
    frames = {}
    for index, wrong, *_ in decisions:
        frames.setdefault(index // FRAME_LEN, []).append(wrong)
    resolved = [frame for frame, wrong in sorted(frames.items()) if np.mean(wrong) < 0.02]
    start = resolved[0] * FRAME_LEN
    errors = [(d[0], d[2], d[3], d[4]) for d in decisions if d[1] and d[0] >= start and d[0] // FRAME_LEN in resolved]

    # one row per symbol: its seven nsy_tr samples, the nsy_eq output and the NCO phase
    stream = np.concatenate([beat["x"] for beat in beats["tr"]])
    eq = {beat["tag"]: beat["x"] for beat in beats["eq"]}
    cfe = {beat["tag"]: beat["x"] for beat in beats["cfe"]}
    fsy = {beat["tag"]: beat["x"] for beat in beats["fsy"]}
    rows = []
    for j, beat in enumerate(beats["tr"][1:-1], start=1):
        tag = beat["tag"]
        if tag not in first or tag not in eq or tag not in cfe:
            continue
        for k in range(8):
            window = stream[16 * j + 2 * k - 3:16 * j + 2 * k + 4]
            if abs(eq[tag][k]) > 0 and abs(cfe[tag][k]) > 0 and abs(fsy[tag][k]) > 0:
                rows.append((first[tag] + k, beat["cycle"], beat["state"], window, eq[tag][k], cfe[tag][k],
                             fsy[tag][k]))
    index = np.array([r[0] for r in rows])
    cycle = np.array([r[1] for r in rows])
    state = np.array([r[2] for r in rows])
    window = np.array([r[3] for r in rows])
    output = np.array([r[4] for r in rows])
    nco = np.exp(1j * (np.angle(np.array([r[5] for r in rows])) - np.angle(output)))
    carrier = np.exp(1j * (np.angle(output) - np.angle(np.array([r[6] for r in rows]))))
    data = sign[index]

    keep = index >= start
    centre = data_aided(window[:, TAPS // 2] * nco, data)
    equalized = data_aided(output * nco, data)
    print(f"{len(rows)} symbols, frame offset {offset}, scored from symbol {start}")
    print("symbols          state  cycles          nsy_tr centre  least squares  nsy_eq     hxx taps / centre, "
          "least-squares taps / centre")
    fitted_blocks = {}
    for lo in range(start, index.max() - args.block // 2, args.block):
        block = keep & (index >= lo) & (index < lo + args.block)
        if block.sum() < args.block // 2:
            continue
        # the fit follows the carrier phase of the block, nsy_cfe and nsy_cpe together
        target = data[block] * carrier[block]
        fitted, *_ = np.linalg.lstsq(window[block], target, rcond=None)
        fitted_blocks[lo] = fitted
        least = data_aided(window @ fitted * nco, data)
        middle = int(np.median(cycle[block]))
        snapshot = min(taps, key=lambda t: abs(t[0] - middle))[1]
        print(f"{lo:7d}+{args.block:<6d}  {np.bincount(state[block]).argmax():5d}  {cycle[block].min():6d}-"
              f"{cycle[block].max():<6d}  {snr_db(centre[block])[0]:9.2f} dB  {snr_db(least[block])[0]:9.2f} dB"
              f"  {snr_db(equalized[block])[0]:6.2f} dB  "
              + " ".join(f"{v:+.2f}" for v in (snapshot / snapshot[TAPS // 2]).real) + "  "
              + " ".join(f"{v:+.2f}" for v in (fitted / fitted[TAPS // 2]).real))

    print(f"{len(errors)} wrong decisions at the nsy_fsy output")
    errors += [(symbol, 0, 0, symbol % 8) for symbol in args.symbol if symbol not in [e[0] for e in errors]]
    for symbol, *_ in errors:
        row = np.flatnonzero(index == symbol)
        if not row.size:
            continue
        row = row[0]
        around = keep & (np.abs(index - symbol) < args.block // 2)
        fitted = min(fitted_blocks.items(), key=lambda b: abs(b[0] + args.block // 2 - symbol))[1]
        least = data_aided(window @ fitted * nco, data)
        print(f"  symbol {symbol} (frame {symbol // FRAME_LEN} position {symbol % FRAME_LEN}), cycle {cycle[row]}, "
              f"state {state[row]}: nsy_eq {equalized[row].real / snr_db(equalized[around])[1]:+.3f}, "
              f"least squares {least[row].real / snr_db(least[around])[1]:+.3f}, "
              f"nsy_tr centre {centre[row].real / snr_db(centre[around])[1]:+.3f} of the symbol level")

    if args.float:
        score_float(args, sign, symbols, start, index.max(), [e[0] for e in errors])


def score_float(args, sign, symbols, first_symbol, last_symbol, wrong):
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "accept"))
    import nsy_float_rx as rx
    codes = np.fromfile(args.prefix + ".codes", dtype=np.int8).reshape(-1, 4)
    sps = rx.CONVERTER_RATE / 2.5e9

    # the stages of nsy_float_rx.receive, kept apart
    v = codes.astype(float)
    x = v[:, 0] + 1j * v[:, 1]
    y = v[:, 2] + 1j * v[:, 3]
    s = rx.mrc(x - x.mean(), y - y.mean())
    s /= np.sqrt(np.mean(np.abs(s) ** 2))
    s = s * np.exp(-2j * np.pi * rx.coarse_frequency(s, sps) * np.arange(len(s)))
    taps = np.arange(-int(16 * sps), int(16 * sps) + 1)
    h = rx.rrc(taps / sps, 0.25)
    s = np.convolve(s, h / np.sqrt(np.sum(h ** 2)), mode="same")
    u = rx.gardner(s / np.sqrt(np.mean(np.abs(s) ** 2)), sps)
    equalized = rx.cma(u / np.sqrt(np.mean(np.abs(u[1::2]) ** 2)))
    decided = rx.viterbi_viterbi(rx.fine_frequency(equalized))

    # the transmitted index of every receiver symbol, from the payload of one frame
    starts = np.flatnonzero((symbols[:, 1] == 1) & (np.arange(len(symbols)) % FRAME_LEN == 0))
    shift = None
    for found, polarity in rx.frames(decided)[2:]:
        guess = np.where(decided[found + 64:found + FRAME_LEN].real * polarity >= 0, 1, -1)
        misses, at = min((np.count_nonzero(guess != sign[t + 64:t + FRAME_LEN]), t)
                         for t in starts if t + FRAME_LEN <= len(sign))
        if misses < 100:
            shift = at - found
            break
    if shift is None:
        sys.exit("the NumPy receiver found no frame of the transmitted symbols")

    # equalizer symbol k is centred on interpolator output 2k + 5, the centre of symbol k + 2
    stages = (("interpolator centres", u[1::2], shift - 2), ("CMA", equalized, shift),
              ("decided", decided, shift))
    print("NumPy receiver on the same converter codes")
    for name, values, first in stages:
        index = np.arange(len(values)) + first
        valid = (index >= 0) & (index < len(sign))
        y = data_aided(values[valid], sign[index[valid]])
        index = index[valid]
        line = []
        for lo in range(first_symbol, last_symbol - args.block // 2, args.block):
            block = (index >= lo) & (index < lo + args.block)
            if block.sum() >= args.block // 2:
                line.append(f"{snr_db(y[block])[0]:.2f}")
        print(f"  {name:21s} " + " ".join(line) + " dB")
        for symbol in wrong:
            row = np.flatnonzero(index == symbol)
            around = np.abs(index - symbol) < args.block // 2
            if row.size:
                print(f"    symbol {symbol}: {y[row[0]].real / snr_db(y[around])[1]:+.3f} of the symbol level")


if __name__ == "__main__":
    main()
