"""Floating-point receive chain for SP-BPSK, the reference for the implementation loss."""

import numpy as np

CONVERTER_RATE = 7.2e9
FRAME_LEN = 1024
PREAMBLE_LEN = 64
PATTERN_A = 0x9E1A6A80FD1238DE


def preamble_symbols(pattern=PATTERN_A):
    bits = np.array([(pattern >> k) & 1 for k in range(PREAMBLE_LEN)])
    return 1.0 - 2.0 * bits


def rrc(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-12
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) < 1e-9
    rest = ~(zero | edge)
    out[zero] = 1.0 - beta + 4.0 * beta / np.pi
    out[edge] = beta / np.sqrt(2.0) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / (
        np.pi * tr * (1 - (4 * beta * tr) ** 2))
    return out


def coarse_frequency(s, sps):
    """Front correction: spectral line of the squared signal at twice the offset."""
    n = 1 << int(np.floor(np.log2(min(len(s), 1 << 18))))
    spectrum = np.abs(np.fft.fft(s[:n] ** 2))
    freqs = np.fft.fftfreq(n)
    # the line lies within the BPSK range of a quarter of the symbol rate
    allowed = np.abs(freqs) <= 0.5 / sps
    peak = np.argmax(np.where(allowed, spectrum, 0.0))
    return freqs[peak] / 2.0


def mrc(x, y, block=16384):
    """Polarization combining on the principal eigenvector of each block."""
    out = np.empty_like(x)
    previous = None
    for start in range(0, len(x), block):
        xs = x[start:start + block]
        ys = y[start:start + block]
        v = np.vstack([xs, ys])
        cov = v @ v.conj().T / v.shape[1]
        _, vectors = np.linalg.eigh(cov)
        w = vectors[:, -1]
        if previous is not None:
            # keep the combined phase continuous between blocks
            w = w * np.exp(-1j * np.angle(np.vdot(previous, w)))
        previous = w
        out[start:start + block] = w.conj() @ v
    return out


def lagrange(p, mu):
    cm1 = -mu * (mu - 1.0) * (mu - 2.0) / 6.0
    c0 = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0
    c1 = -(mu + 1.0) * mu * (mu - 2.0) / 2.0
    c2 = (mu + 1.0) * mu * (mu - 1.0) / 6.0
    return cm1 * p[0] + c0 * p[1] + c1 * p[2] + c2 * p[3]


def gardner(s, sps, kp=1e-2, ki=5e-5):
    """Gardner timing recovery with cubic Lagrange interpolation, two outputs per symbol."""
    half = sps / 2.0
    t = 2.0
    integ = 0.0
    previous = 0.0j
    count = int((len(s) - 4) / sps) - 2
    out = np.empty(2 * count, dtype=complex)
    for k in range(count):
        i = int(t)
        mid = lagrange(s[i - 1:i + 3], t - i)
        t += half
        i = int(t)
        centre = lagrange(s[i - 1:i + 3], t - i)
        out[2 * k] = mid
        out[2 * k + 1] = centre
        error = np.real(np.conj(mid) * (previous - centre))
        previous = centre
        integ += ki * error
        t += half + kp * error + integ
    return out


def cma(u, taps=11, step=2e-3, radius=1.0):
    """T/2-spaced constant modulus equalizer, one output per symbol."""
    w = np.zeros(taps, dtype=complex)
    w[taps // 2] = 1.0
    windows = np.lib.stride_tricks.sliding_window_view(u, taps)[::2, ::-1]
    out = np.empty(len(windows), dtype=complex)
    for k, window in enumerate(windows):
        y = np.dot(w, window)
        out[k] = y
        w += step * y * (radius - abs(y) ** 2) * np.conj(window)
    return out


def fine_frequency(y, window=256, smooth=0.02):
    """M-th power differential estimate per window, low-pass, derotation."""
    z = y ** 2
    d = z[1:] * np.conj(z[:-1])
    windows = len(d) // window
    sums = d[:windows * window].reshape(windows, window).sum(axis=1)
    raw = np.angle(sums) / (2.0 * 2.0 * np.pi)
    smoothed = np.empty(windows)
    state = raw[0]
    for m in range(windows):
        state += smooth * (raw[m] - state)
        smoothed[m] = state
    per_symbol = np.repeat(smoothed, window)
    per_symbol = np.concatenate([per_symbol, np.full(len(y) - len(per_symbol), smoothed[-1])])
    phase = 2.0 * np.pi * np.cumsum(per_symbol)
    return y * np.exp(-1j * phase)


def viterbi_viterbi(y, window=64):
    """Block phase estimate of the squared symbols, unwrapped over the pi ambiguity."""
    z = y ** 2
    sums = np.convolve(z, np.ones(window), mode="same")
    theta = np.unwrap(np.angle(sums)) / 2.0
    return y * np.exp(-1j * theta)


def receive(codes, sps):
    """Converter codes (N x 4, XI XQ YI YQ) to phase-corrected symbols."""
    v = codes.astype(float)
    x = v[:, 0] + 1j * v[:, 1]
    y = v[:, 2] + 1j * v[:, 3]
    x -= x.mean()
    y -= y.mean()
    s = mrc(x, y)
    s /= np.sqrt(np.mean(np.abs(s) ** 2))

    offset = coarse_frequency(s, sps)
    s = s * np.exp(-2j * np.pi * offset * np.arange(len(s)))

    span = 16
    n = np.arange(-int(span * sps), int(span * sps) + 1)
    h = rrc(n / sps, 0.25)
    s = np.convolve(s, h / np.sqrt(np.sum(h ** 2)), mode="same")
    s /= np.sqrt(np.mean(np.abs(s) ** 2))

    u = gardner(s, sps)
    u /= np.sqrt(np.mean(np.abs(u[1::2]) ** 2))
    sym = cma(u)
    sym = fine_frequency(sym)
    sym = viterbi_viterbi(sym)
    return sym, offset


def frames(sym, threshold=0.6):
    """Preamble positions and the sign that resolves the pi ambiguity of each frame."""
    pre = preamble_symbols()
    r = np.real(sym)
    corr = np.correlate(r, pre, mode="valid") / PREAMBLE_LEN
    scale = np.sqrt(np.mean(r ** 2))
    found = []
    n = 0
    while n < len(corr):
        if abs(corr[n]) > threshold * scale:
            best = n + int(np.argmax(np.abs(corr[n:n + 8])))
            found.append((best, np.sign(corr[best])))
            n = best + FRAME_LEN - 8
        else:
            n += 1
    return found


def count_errors(sym, tx_sign, tx_class, skip_frames=20):
    """Hard-decision errors on the payload of every frame after the first skip_frames."""
    found = frames(sym)
    r = np.real(sym)
    starts = np.flatnonzero((tx_class == 1) & (np.arange(len(tx_class)) % FRAME_LEN == 0))
    errors = 0
    bits = 0
    offset = None
    for index, (start, sign) in enumerate(found):
        if start + FRAME_LEN > len(r):
            break
        decided = np.where(r[start + PREAMBLE_LEN:start + FRAME_LEN] * sign >= 0, 1, -1)
        if offset is None:
            best = None
            for tx_start in starts:
                if tx_start + FRAME_LEN > len(tx_sign):
                    break
                e = np.count_nonzero(decided != tx_sign[tx_start + PREAMBLE_LEN:tx_start + FRAME_LEN])
                if best is None or e < best[0]:
                    best = (e, tx_start)
            if best is None or best[0] > FRAME_LEN // 8:
                continue
            offset = best[1] - start
        tx_start = int(round((start + offset) / FRAME_LEN)) * FRAME_LEN
        if tx_start + FRAME_LEN > len(tx_sign) or index < skip_frames:
            continue
        errors += int(np.count_nonzero(decided != tx_sign[tx_start + PREAMBLE_LEN:tx_start + FRAME_LEN]))
        bits += FRAME_LEN - PREAMBLE_LEN
    return errors, bits, len(found)
