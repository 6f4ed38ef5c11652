import numpy as np

TRIBS = 4


def ref_symbols(nibbles):
    """training reference as (4, T) of +1 and -1, tributaries XI, XQ, YI, YQ"""
    nibbles = np.asarray(nibbles, dtype=np.int64)
    return np.stack([1 - 2 * ((nibbles >> bit) & 1) for bit in range(TRIBS)]).astype(float)


def complex_pols(values):
    values = np.asarray(values, dtype=float)
    return values[0] + 1j * values[1], values[2] + 1j * values[3]


def wrap_turn(value):
    return value - np.round(value)


def offset_step(x, d, t, m):
    """coarse offset in turns per symbol from the weighted lag sums of the training"""
    rx, ry = complex_pols(np.asarray(x, dtype=float)[:, :t])
    dx, dy = complex_pols(d[:, :t])
    angles = []
    for lag in range(1, m + 1):
        delta = (dx[lag:] * np.conj(dx[:-lag]) + dy[lag:] * np.conj(dy[:-lag])) / 2
        lagged = rx[lag:] * np.conj(rx[:-lag]) + ry[lag:] * np.conj(ry[:-lag])
        angles.append(np.angle(np.sum(np.conj(delta) * lagged)) / (2 * np.pi))

    # lag 1 keeps its principal value, later lags are unwrapped against the slope so far
    unwrapped = np.zeros(m + 1)
    for lag in range(1, m + 1):
        if lag == 1:
            unwrapped[1] = angles[0]
            continue
        if lag == 2:
            pred = 2 * unwrapped[1]
        else:
            known = 2 * ((lag + 1) // 2) - 2
            lags = np.arange(1, known + 1)
            pred = lag * np.dot(lags, unwrapped[1:known + 1]) / np.dot(lags, lags)
        unwrapped[lag] = pred + wrap_turn(angles[lag - 1] - pred)
    lags = np.arange(1, m + 1)
    return float(np.dot(lags, unwrapped[1:]) / np.dot(lags, lags))


def target(d, step, amp, t):
    k = np.arange(t)
    rotation = np.exp(2j * np.pi * step * k)
    dx, dy = complex_pols(d[:, :t])
    tx, ty = amp * dx * rotation, amp * dy * rotation
    return np.stack([tx.real, tx.imag, ty.real, ty.imag])


def regressors(x, ntaps):
    """u[(a, n), k] = x[a, k + n - H], zero outside the burst"""
    x = np.asarray(x, dtype=float)
    half = (ntaps - 1) // 2
    length = x.shape[1]
    padded = np.zeros((TRIBS, length + 2 * half))
    padded[:, half:half + length] = x
    u = np.zeros((TRIBS * ntaps, length))
    for a in range(TRIBS):
        for n in range(ntaps):
            u[a * ntaps + n] = padded[a, n:n + length]
    return u


def correlations(x, tgt, t, ntaps):
    """R from the lag correlations inside the training, block Toeplitz, and P"""
    x = np.asarray(x, dtype=float)[:, :t]
    half = (ntaps - 1) // 2
    dim = TRIBS * ntaps
    lagged = np.zeros((TRIBS, TRIBS, ntaps))
    for lag in range(ntaps):
        lagged[:, :, lag] = x[:, :t - lag] @ x[:, lag:].T
    r = np.zeros((dim, dim))
    for a in range(TRIBS):
        for b in range(TRIBS):
            for n in range(ntaps):
                for n2 in range(ntaps):
                    r[a * ntaps + n, b * ntaps + n2] = (lagged[a, b, n2 - n] if n2 >= n
                                                        else lagged[b, a, n - n2])
    p = np.zeros((dim, TRIBS))
    for a in range(TRIBS):
        for n in range(ntaps):
            shift = n - half
            lo, hi = max(0, -shift), min(t, t - shift)
            p[a * ntaps + n] = tgt[:, lo:hi] @ x[a, lo + shift:hi + shift]
    return r, p


def solve(x, nibbles, t, m, ntaps, amp=128, lam=4096.0):
    """taps (4K x 4, in output units per input unit), step and the training residual ratio"""
    d = ref_symbols(nibbles)
    step = offset_step(x, d, t, m)
    tgt = target(d, step, amp, t)
    r, p = correlations(x, tgt, t, ntaps)
    taps = np.linalg.solve(r + lam * np.eye(len(r)), p)
    energy = float((tgt * tgt).sum())
    residual = energy - float((taps * p).sum())
    return dict(taps=taps, step=step, ratio=residual / energy if energy > 0 else 1.0)


def fir(x, taps, ntaps):
    """output tributaries (4, N), unrounded"""
    return taps.T @ regressors(x, ntaps)
