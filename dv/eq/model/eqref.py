import numpy as np

import eqparams  # noqa: F401  puts the carrier recovery model on the path
from params import Params as CrParams, ls_coef
from refmodel import cordic, wrap

TRIBS = 4
GJ_W = 18
W_TAP = 12
TAP_FRAC = 9
QUAL_MAX = (1 << 16) - 1

# right half of the working matrix at the scale of the left, taken back in the tap shift
GJ_ONE_SHIFT = GJ_W - 2
MASK32 = (1 << 32) - 1

_CR = CrParams()
ATAN_TABLE = list(_CR.atan_table)
COS = _CR.cos_array
SIN = _CR.sin_array
ANG_W = _CR.ang_w
CORDIC_W = _CR.cordic_w
CORDIC_X_W = _CR.cordic_x_w
CORDIC_ITERS = _CR.cordic_iters
LUT_MASK = (1 << _CR.lut_idx_w) - 1


def sat_int(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def nb(value):
    value = int(value)
    return value.bit_length() if value >= 0 else (-value - 1).bit_length()


def nb_array(values):
    # exact while every magnitude stays below 2^53
    values = np.asarray(values, dtype=np.int64)
    magnitude = np.where(values < 0, ~values, values)
    assert magnitude.size == 0 or int(magnitude.max()) < (1 << 52)
    return np.frexp(magnitude.astype(np.float64))[1].astype(np.int64)


def ref_to_d(nibbles):
    nibbles = np.asarray(nibbles, dtype=np.int64)
    return np.stack([1 - 2 * ((nibbles >> bit) & 1) for bit in range(TRIBS)])


# coarse offset

def foe_sums(x, d, t, m):
    x = np.asarray(x, dtype=np.int64)[:, :t]
    d = np.asarray(d, dtype=np.int64)[:, :t]
    c0 = 2 * int((x * x).sum())
    sums = []
    for lag in range(1, m + 1):
        # delta parts are exact halves of even numbers
        dr = (d[0, lag:] * d[0, :-lag] + d[1, lag:] * d[1, :-lag] +
              d[2, lag:] * d[2, :-lag] + d[3, lag:] * d[3, :-lag])
        di = (d[1, lag:] * d[0, :-lag] - d[0, lag:] * d[1, :-lag] +
              d[3, lag:] * d[2, :-lag] - d[2, lag:] * d[3, :-lag])
        assert not (np.any(dr & 1) or np.any(di & 1))
        dr >>= 1
        di >>= 1
        gr = (x[0, lag:] * x[0, :-lag] + x[1, lag:] * x[1, :-lag] +
              x[2, lag:] * x[2, :-lag] + x[3, lag:] * x[3, :-lag])
        gi = (x[1, lag:] * x[0, :-lag] - x[0, lag:] * x[1, :-lag] +
              x[3, lag:] * x[2, :-lag] - x[2, lag:] * x[3, :-lag])
        sums.append((int((dr * gr + di * gi).sum()), int((dr * gi - di * gr).sum())))
    return c0, sums


def foe_angles(c0, sums):
    shift = max(0, int(c0).bit_length() - (CORDIC_W - 2))
    re = np.array([v[0] >> shift for v in sums], dtype=np.int64)
    im = np.array([v[1] >> shift for v in sums], dtype=np.int64)
    limit = 1 << (CORDIC_X_W - 1)
    assert np.all(np.abs(re) < limit) and np.all(np.abs(im) < limit)
    phi, mag = cordic(re, im, ATAN_TABLE, CORDIC_ITERS, ANG_W)
    return [int(v) for v in phi], [int(v) for v in mag]


def foe_step(c0, sums, m):
    phi, _ = foe_angles(c0, sums[:m])
    coef = [ls_coef(k) for k in range(m + 1)]
    unwrapped = [0] * (m + 1)
    weighted = [0] * (m + 1)
    for lag in range(1, m + 1):
        if lag == 1:
            unwrapped[1] = phi[0]
        else:
            if lag == 2:
                pred = 2 * unwrapped[1]
            else:
                k = 2 * ((lag + 1) // 2) - 2
                slope = (weighted[k] * coef[k] + (1 << 31)) >> 32
                pred = lag * slope
            unwrapped[lag] = pred + int(wrap(phi[lag - 1] - pred, ANG_W))
        weighted[lag] = weighted[lag - 1] + lag * unwrapped[lag]
    return sat_int((weighted[m] * coef[m] + (1 << 23)) >> 24, 32)


# target

def nco_index(w, count):
    k = np.arange(count, dtype=np.int64)
    theta = (k * (int(w) & MASK32)) & MASK32
    return ((theta + (1 << 21)) >> 22) & LUT_MASK


def target(d, w, amp, t):
    d = np.asarray(d, dtype=np.int64)[:, :t]
    index = nco_index(w, t)
    cos, sin = COS[index], SIN[index]
    out = np.zeros((TRIBS, t), dtype=np.int64)
    for pol in range(2):
        di, dq = d[2 * pol], d[2 * pol + 1]
        out[2 * pol] = (amp * (di * cos - dq * sin) + (1 << 10)) >> 11
        out[2 * pol + 1] = (amp * (di * sin + dq * cos) + (1 << 10)) >> 11
    return out


def energy(tgt):
    tgt = np.asarray(tgt, dtype=np.int64)
    return int((tgt * tgt).sum())


# correlations

def r_index(a, b, l):
    if l == 0:
        lo, hi = min(a, b), max(a, b)
        return lo * TRIBS - lo * (lo - 1) // 2 + (hi - lo)
    return 10 + (l - 1) * 16 + a * TRIBS + b


def p_index(a, n, c, k):
    return (a * k + n) * TRIBS + c


def tap_index(c, a, n, k):
    return (c * TRIBS + a) * k + n


def r_corrs(x, t, k):
    x = np.asarray(x, dtype=np.int64)[:, :t]
    out = [0] * (10 + 16 * (k - 1))
    for l in range(k):
        for a in range(TRIBS):
            for b in range(TRIBS):
                if l == 0 and b < a:
                    continue
                out[r_index(a, b, l)] = int((x[a, :t - l] * x[b, l:t]).sum())
    return out


def p_corrs(x, tgt, t, k):
    x = np.asarray(x, dtype=np.int64)[:, :t]
    tgt = np.asarray(tgt, dtype=np.int64)[:, :t]
    half = (k - 1) // 2
    out = [0] * (TRIBS * k * TRIBS)
    for a in range(TRIBS):
        for n in range(k):
            offset = n - half
            lo, hi = max(0, -offset), min(t, t - offset)
            for c in range(TRIBS):
                out[p_index(a, n, c, k)] = int((x[a, lo + offset:hi + offset] * tgt[c, lo:hi]).sum())
    return out


def r_matrix(rlist, k):
    dim = TRIBS * k
    matrix = [[0] * dim for _ in range(dim)]
    for a in range(TRIBS):
        for n in range(k):
            for b in range(TRIBS):
                for n2 in range(k):
                    if n2 >= n:
                        value = rlist[r_index(a, b, n2 - n)]
                    else:
                        value = rlist[r_index(b, a, n - n2)]
                    matrix[a * k + n][b * k + n2] = value
    return matrix


def p_matrix(plist, k):
    return [[plist[i * TRIBS + c] for c in range(TRIBS)] for i in range(TRIBS * k)]


# elimination

def eliminate_work(rlist, lam, k):
    dim = TRIBS * k
    a0 = np.array(r_matrix(rlist, k), dtype=np.int64) + int(lam) * np.eye(dim, dtype=np.int64)
    sh0 = max(0, int(nb_array(a0).max()) - (GJ_W - 1))
    work = np.zeros((dim, 2 * dim), dtype=np.int64)
    work[:, :dim] = a0 >> sh0
    work[np.arange(dim), dim + np.arange(dim)] = 1 << GJ_ONE_SHIFT

    rows_all = np.arange(dim)
    for pivot in range(dim):
        rows = rows_all[rows_all != pivot]
        v = work[pivot, pivot] * work[rows, :] - work[rows, pivot][:, None] * work[pivot, :][None, :]
        shift = nb_array(v).max(axis=1) - (GJ_W - 1)
        down = np.maximum(shift, 0)[:, None]
        up = np.maximum(-shift, 0)[:, None]
        work[rows, :] = np.where(shift[:, None] > 0, v >> down, v << up)

    q, nbits, pivot_ok = [], [], []
    for i in range(dim):
        pivot_value = int(work[i, i])
        if pivot_value > 0:
            bits = nb(pivot_value)
            nbits.append(bits)
            q.append((1 << (2 * GJ_W - 3)) // (pivot_value << (GJ_W - 1 - bits)))
            pivot_ok.append(True)
        else:
            # not defined for a failed pivot, its taps are zero
            nbits.append(0)
            q.append(0)
            pivot_ok.append(False)
    x = [[int(v) for v in row] for row in work[:, dim:]]
    return {"x": x, "q": q, "nb": nbits, "sh0": sh0, "pivot_ok": pivot_ok}, work


def eliminate(rlist, lam, k):
    return eliminate_work(rlist, lam, k)[0]


# taps and quality

def tap_matrix(gj, plist, k):
    dim = TRIBS * k
    pmat = p_matrix(plist, k)
    out = [[0] * TRIBS for _ in range(dim)]
    for i in range(dim):
        if not gj["pivot_ok"][i]:
            continue
        shift = GJ_W - 2 + gj["nb"][i] + gj["sh0"] - TAP_FRAC + GJ_ONE_SHIFT
        row = gj["x"][i]
        for c in range(TRIBS):
            s = sum(row[j] * pmat[j][c] for j in range(dim))
            out[i][c] = sat_int((s * gj["q"][i] + (1 << (shift - 1))) >> shift, W_TAP)
    return out


def fit(wmat, plist, et, thr, pivot_ok, k):
    pmat = p_matrix(plist, k)
    f = sum(wmat[i][c] * pmat[i][c] for i in range(TRIBS * k) for c in range(TRIBS))
    residual = (et << TAP_FRAC) - f
    fit_ok = all(pivot_ok) and et > 0 and (residual << 16) < thr * (et << TAP_FRAC)
    if et == 0:
        quality = QUAL_MAX
    elif residual <= 0:
        quality = 0
    else:
        quality = min(QUAL_MAX, (residual << 16) // (et << TAP_FRAC))
    return fit_ok, quality, residual


def flatten(wmat, k):
    flat = [0] * (TRIBS * TRIBS * k)
    for c in range(TRIBS):
        for a in range(TRIBS):
            for n in range(k):
                flat[tap_index(c, a, n, k)] = wmat[a * k + n][c]
    return flat


def taps(gj, plist, et, thr, k):
    wmat = tap_matrix(gj, plist, k)
    fit_ok, quality, _ = fit(wmat, plist, et, thr, gj["pivot_ok"], k)
    return flatten(wmat, k), fit_ok, quality


def identity_set(k):
    half = (k - 1) // 2
    flat = [0] * (TRIBS * TRIBS * k)
    for c in range(TRIBS):
        flat[tap_index(c, c, half, k)] = 1 << TAP_FRAC
    return flat


# filter

def fir(x, taps_flat, k):
    x = np.asarray(x, dtype=np.int64)
    half = (k - 1) // 2
    length = x.shape[1]
    w = np.asarray(taps_flat, dtype=np.int64).reshape(TRIBS, TRIBS, k)
    padded = np.zeros((TRIBS, length + 2 * half), dtype=np.int64)
    padded[:, half:half + length] = x
    acc = np.zeros((TRIBS, length), dtype=np.int64)
    for a in range(TRIBS):
        for n in range(k):
            acc += w[:, a, n][:, None] * padded[a, n:n + length][None, :]
    out = (acc + (1 << (TAP_FRAC - 1))) >> TAP_FRAC
    return np.clip(out, -512, 511)


# whole job

def solve_job(x, d, t, m, amp, lam, thr, k):
    c0, sums = foe_sums(x, d, t, m)
    w = foe_step(c0, sums, m)
    tgt = target(d, w, amp, t)
    rlist = r_corrs(x, t, k)
    plist = p_corrs(x, tgt, t, k)
    et = energy(tgt)
    gj = eliminate(rlist, lam, k)
    flat, fit_ok, quality = taps(gj, plist, et, thr, k)
    return {"w": w, "taps": flat, "fit_ok": fit_ok, "quality": quality, "et": et}
