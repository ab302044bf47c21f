#!/usr/bin/env python3
"""Search the reset values of preamble patterns A and B.

Minimizes the peak aperiodic autocorrelation sidelobe of each pattern and the
peak aperiodic cross-correlation between them, by seeded hill climbing. The
printed values are the PATTERN_A_RESET and PATTERN_B_RESET constants of nsy_pkg.
"""
import numpy as np

N = 64
rng = np.random.default_rng(20261220)


def symbols(word):
    return np.array([1 - 2 * ((word >> i) & 1) for i in range(N)], dtype=np.int64)


def auto_psl(s):
    c = np.correlate(s, s, mode="full")
    c[N - 1] = 0
    return np.abs(c).max()


def cross_peak(a, b):
    return np.abs(np.correlate(a, b, mode="full")).max()


def cost(a, b):
    return max(auto_psl(a), auto_psl(b)) * 4 + cross_peak(a, b)


def climb(a, b, steps):
    best = cost(a, b)
    for _ in range(steps):
        which = rng.integers(2)
        idx = rng.integers(N)
        target = a if which == 0 else b
        target[idx] = -target[idx]
        trial = cost(a, b)
        if trial <= best:
            best = trial
        else:
            target[idx] = -target[idx]
    return best


def word(s):
    return sum(1 << i for i in range(N) if s[i] < 0)


best = None
for restart in range(40):
    a = rng.choice([-1, 1], N)
    b = rng.choice([-1, 1], N)
    c = climb(a, b, 6000)
    if best is None or c < best[0]:
        best = (c, a.copy(), b.copy())

_, a, b = best
print(f"PATTERN_A_RESET = 64'h{word(a):016x}  psl {auto_psl(a)}")
print(f"PATTERN_B_RESET = 64'h{word(b):016x}  psl {auto_psl(b)}")
print(f"cross peak {cross_peak(a, b)}")
