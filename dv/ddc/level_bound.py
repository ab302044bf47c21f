#!/usr/bin/env python3
"""Bound of the limited beat power B_L of nsy_ddc at the lowest levels L.

The samples of one output beat are scaled with at most two successive values of L, so an
attack from the floor (L = 64) needs B_L > T_L = 2^21 with L at most 65, and reaching the
floor needs it with L at most 66. The script fails unless the bound stays below T_L at
L = 64, 65 and 66. Only n = 6 is computed, because every other decimation scales its output
by at most half as much. The taps and the sine table follow the nsy_ddc chapter.
"""
import cmath
import math
import sys

CENTRE = 16384
TAPS = [10044, -2475, 744, -121]
SCALE = 1 << 15
STAGES = 6
SPACING = 1 << STAGES
TARGET = 1 << 21
INPUT_MAX = 512


def halfband():
    taps = [0.0] * 15
    taps[7] = CENTRE / SCALE
    for u, value in enumerate(TAPS, 1):
        taps[7 + 2 * u - 1] = taps[7 - (2 * u - 1)] = value / SCALE
    return taps


def convolve(a, b):
    out = [0.0] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        if x:
            for j, y in enumerate(b):
                out[i + j] += x * y
    return out


def cascade(stages):
    """Impulse response of the first stages at the input rate."""
    response = [1.0]
    for stage in range(stages):
        step = 1 << stage
        upsampled = [0.0] * (14 * step + 1)
        for index, value in enumerate(halfband()):
            upsampled[index * step] = value
        response = convolve(response, upsampled)
    return response


def main():
    response = cascade(STAGES)
    norm = sum(abs(x) for x in response)

    # mixer output magnitude, from the largest input and the largest sine table vector
    sine = [round(2047 * math.sin(2 * math.pi * i / 1024)) for i in range(257)]
    vector = max(math.hypot(sine[i], sine[256 - i]) for i in range(257))
    mixer = INPUT_MAX * math.sqrt(2) * vector / 256 + 0.5 * math.sqrt(2)

    # rounding of stage r, at most half a code per rail, passes the stages after it
    rounding = sum(0.5 * math.sqrt(2) * sum(abs(x) for x in cascade(STAGES - r)) for r in range(1, STAGES + 1))
    single = norm * mixer + rounding

    # two samples of a stream SPACING input samples apart share most of their input
    pair_norm = 0.0
    shifted = [0.0] * SPACING + response
    padded = response + [0.0] * SPACING
    for step in range(720):
        turn = cmath.exp(2j * math.pi * step / 720)
        pair_norm = max(pair_norm, sum(abs(a + turn * b) for a, b in zip(padded, shifted)))
    pair = pair_norm * mixer + 2 * rounding

    print("cascade L1 norm %.4f, mixer output at most %.1f, sample magnitude at most %.1f" % (norm, mixer, single))
    print("pair L1 norm %.4f, two samples %d input samples apart at most %.1f together" % (pair_norm, SPACING, pair))
    failed = False
    for level in (64, 65, 66):
        def limited(magnitude):
            return magnitude * level / 2048 + 0.5 * math.sqrt(2)

        # each stream has eight pairs per beat, and a pair is largest with one sample at its maximum
        other = max(pair - single, 0.0)
        bound = 2 * 8 * (limited(single) ** 2 + limited(other) ** 2)
        below = bound < TARGET
        failed = failed or not below
        print("L = %d: B_L at most %.0f against T_L = %d, %s" % (level, bound, TARGET, "below" if below else "NOT below"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
