import math

import numpy as np
from scipy.special import i0

KAISER_BETA = 5.0


def sat(value, width):
    high = (1 << (width - 1)) - 1
    return np.clip(value, -high - 1, high)


def wrap_int(value, width):
    mask = (1 << width) - 1
    half = 1 << (width - 1)
    return ((int(value) + half) & mask) - half


def bitlen(value):
    return int(value).bit_length()


def round_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


# tables

def coef_table(p):
    table = np.zeros((p.ph, p.taps), dtype=np.int64)
    for ph in range(p.ph):
        for t in range(p.taps):
            x = t - p.tap_before - ph / p.ph
            if abs(x) >= 4:
                continue
            window = i0(KAISER_BETA * math.sqrt(1 - (x / 4) ** 2)) / i0(KAISER_BETA)
            table[ph, t] = round_away((1 << p.coef_frac) * np.sinc(x) * window)
    return table


def rsq_table():
    return {i: round_away(2 ** 25 / math.sqrt((i + 0.5) * 2 ** 14)) for i in range(16, 64)}


# pattern

def pattern_symbols(nibbles):
    bits = (np.asarray(nibbles, dtype=np.int64)[:, None] >> np.arange(4)) & 1
    d = 1 - 2 * bits
    return d[:, 0] + 1j * d[:, 1], d[:, 2] + 1j * d[:, 3]


def weights(nibbles):
    """integer weights v_k, k = 1 to D-1, as (re, im)"""
    dx, dy = pattern_symbols(nibbles)
    v = (np.conj(dx[:-1]) * dx[1:] + np.conj(dy[:-1]) * dy[1:]) / 2
    return np.rint(v.real).astype(np.int64), np.rint(v.imag).astype(np.int64)


def pattern_words(nibbles):
    words = []
    for w in range(len(nibbles) // 8):
        value = 0
        for s in range(8):
            value |= int(nibbles[8 * w + s]) << (4 * s)
        words.append(value)
    return words


def words_to_nibbles(words, d):
    return np.array([(words[k // 8] >> (4 * (k % 8))) & 0xF for k in range(d)], dtype=np.int64)


# detection

def z_and_e(p, r):
    """Z(n) and e(n) of samples r (4, N) as XI, XQ, YI, YQ; Z(0) and Z(1) use zeros before"""
    r = np.asarray(r, dtype=np.int64)
    prev = np.zeros_like(r)
    prev[:, 2:] = r[:, :-2]
    xi, xq, yi, yq = r
    pxi, pxq, pyi, pyq = prev
    half = 1 << (p.z_shift - 1)
    zr = pxi * xi + pxq * xq + pyi * yi + pyq * yq
    zi = pxi * xq - pxq * xi + pyi * yq - pyq * yi
    zr = sat((zr + half) >> p.z_shift, p.z_w)
    zi = sat((zi + half) >> p.z_shift, p.z_w)
    e = (xi * xi + xq * xq + yi * yi + yq * yq + half) >> p.z_shift
    return zr, zi, e


def correlate(p, zr, zi, e, vr, vi, cands):
    """C, E and P at the candidate samples cands (indices into the arrays)"""
    cands = np.asarray(cands, dtype=np.int64)
    cr = np.zeros(len(cands), dtype=np.int64)
    ci = np.zeros(len(cands), dtype=np.int64)
    energy = np.zeros(len(cands), dtype=np.int64)
    for k in range(p.d):
        idx = cands + 2 * k
        energy += e[idx]
        if k == 0:
            continue
        a, b = vr[k - 1], vi[k - 1]
        cr += a * zr[idx] + b * zi[idx]
        ci += a * zi[idx] - b * zr[idx]
    metric = cr * cr + ci * ci
    return cr, ci, energy, metric


def detect(p, r, first, last, nibbles, thr):
    """peak, found and fine position over the candidates first to last (sample indices of r)"""
    zr, zi, e = z_and_e(p, r)
    vr, vi = weights(nibbles)
    cands = np.arange(first - 1, last + 2)
    cr, ci, energy, metric = correlate(p, zr, zi, e, vr, vi, cands)
    inside = metric[1:-1]
    k = int(np.argmax(inside))
    peak = first + k
    pm, p0, pp = int(metric[k]), int(metric[k + 1]), int(metric[k + 2])
    en = int(energy[k + 1])
    found = p0 > 0 and (p0 << p.thr_frac) >= thr * en * en
    num = pp - pm
    den = 2 * (2 * p0 - pm - pp)
    if den <= 0:
        u = 0
    else:
        u = min(16, (32 * abs(num)) // den)
        u = u if num >= 0 else -u
    return dict(peak=peak, found=found, fine=u, metric=p0, energy=en, x=32 * peak + u,
                c=(int(cr[k + 1]), int(ci[k + 1])), metrics=metric, first=first)


# clock tone

def tone_fields(p, r, beat):
    """the ten sums of input beat b of samples r (4, N); the sample after the beat reads 0 past N"""
    lo = beat * p.spb
    seg = np.zeros((4, p.spb + 1), dtype=np.int64)
    hi = min(r.shape[1], lo + p.spb + 1)
    if hi > lo:
        seg[:, :hi - lo] = r[:, lo:hi]
    xi, xq, yi, yq = seg
    sign = np.where(np.arange(p.spb) % 2 == 0, 1, -1)
    a = slice(0, p.spb)
    b = slice(1, p.spb + 1)
    p11 = xi[a] ** 2 + xq[a] ** 2
    p22 = yi[a] ** 2 + yq[a] ** 2
    f = {}
    f["s11e"] = int(p11[0::2].sum())
    f["s11o"] = int(p11[1::2].sum())
    f["s22e"] = int(p22[0::2].sum())
    f["s22o"] = int(p22[1::2].sum())
    # x conj(y)
    f["s12r"] = int((sign * (xi[a] * yi[a] + xq[a] * yq[a])).sum())
    f["s12i"] = int((sign * (xq[a] * yi[a] - xi[a] * yq[a])).sum())
    f["h11"] = int((sign * (xi[a] * xi[b] + xq[a] * xq[b])).sum())
    f["h22"] = int((sign * (yi[a] * yi[b] + yq[a] * yq[b])).sum())
    # x(n) conj(y(n+1)) + x(n+1) conj(y(n))
    re = xi[a] * yi[b] + xq[a] * yq[b] + xi[b] * yi[a] + xq[b] * yq[a]
    im = xq[a] * yi[b] - xi[a] * yq[b] + xq[b] * yi[a] - xi[b] * yq[a]
    f["h12r"] = int((sign * re).sum())
    f["h12i"] = int((sign * im).sum())
    return f


TONE_KEYS = ["s11e", "s11o", "s22e", "s22o", "s12r", "s12i", "h11", "h22", "h12r", "h12i"]


def cordic(p, x, y):
    """vectoring CORDIC of the Bursa-CR interface: magnitude and angle, one turn 2^24"""
    x, y = int(x), int(y)
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << (p.ang_w - 1)
    for i in range(p.cordic_iters):
        dx, dy = y >> i, x >> i
        if y < 0:
            x, y, angle = x - dx, y + dy, angle - p.atan_table[i]
        else:
            x, y, angle = x + dx, y - dy, angle + p.atan_table[i]
    return x, wrap_int(angle, p.ang_w)


def tone_phase(p, sums):
    """trace and determinant phases of one smoothed beat: (pt, p1, strong, weak)"""
    area = sums["s11e"] + sums["s11o"] + sums["s22e"] + sums["s22o"]
    sh = max(0, bitlen(area) - p.norm_w)
    s11 = (sums["s11e"] - sums["s11o"]) >> sh
    s22 = (sums["s22e"] - sums["s22o"]) >> sh
    a = sums["s12r"] >> sh
    b = sums["s12i"] >> sh
    an = area >> sh
    e11 = (p.eta * (sums["h11"] >> sh) + (1 << 11)) >> 12
    e22 = (p.eta * (sums["h22"] >> sh) + (1 << 11)) >> 12
    c = (p.eta * (sums["h12r"] >> sh) + (1 << 12)) >> 13
    d = (p.eta * (sums["h12i"] >> sh) + (1 << 12)) >> 13
    tr, ti = s11 + s22, e11 + e22
    dr = s11 * s22 - e11 * e22 - a * a - b * b + c * c + d * d
    di = s11 * e22 + e11 * s22 - 2 * a * c - 2 * b * d
    dr = int(sat(dr >> p.det_shift, p.cordic_in_w))
    di = int(sat(di >> p.det_shift, p.cordic_in_w))
    tr = int(sat(tr, p.cordic_in_w))
    ti = int(sat(ti, p.cordic_in_w))
    mt, at = cordic(p, tr, ti)
    md, ad = cordic(p, dr, di)
    k_det = p.k_trace * md << (p.det_shift - p.k_trace_frac)
    strong = mt * mt >= k_det
    weak = mt * mt + k_det < (p.k_weak * an * an) >> p.k_weak_frac
    pt = wrap_int((at % (1 << 24)) >> 8, 16)
    p1 = wrap_int((ad % (1 << 24)) >> 9, 16)
    return dict(pt=pt, p1=p1, strong=strong, weak=weak, mt=mt, md=md, at=at, ad=ad, an=an)


def nearer(p1, ref):
    p2 = wrap_int(p1 + (1 << 15), 16)
    d1 = abs(wrap_int(p1 - ref, 16))
    d2 = abs(wrap_int(p2 - ref, 16))
    return p1 if d1 <= d2 else p2


def smooth(p, fields, b, first, last, half):
    sums = dict.fromkeys(TONE_KEYS, 0)
    for q in range(max(first, b - half), min(last, b + half) + 1):
        for key in TONE_KEYS:
            sums[key] += fields[q][key]
    return sums


def phases(p, fields, first, count, half, x):
    """Phi of the burst beats first .. first + count - 1, with the limit flags"""
    last = first + count - 1
    pref = wrap_int((x % 64) << 10, 16)
    out, limited, info = [], [], []
    phi_b = 0
    for j in range(count):
        b = first + j
        tone = tone_phase(p, smooth(p, fields, b, first, last, half))
        info.append(tone)
        ref = pref if j == 0 else out[-1]
        if tone["weak"]:
            value = ref
            pick = None
        elif tone["strong"]:
            pick = tone["pt"]
        else:
            pick = nearer(tone["p1"], wrap_int(ref, 16) if j == 0 else ref)
        if j == 0:
            phi_b = value if pick is None else pick
            out.append(phi_b)
            limited.append(False)
            continue
        if pick is None:
            out.append(out[-1])
            limited.append(False)
            continue
        value = out[-1] + wrap_int(pick - out[-1], 16)
        low, high = phi_b - (1 << 16), phi_b + (1 << 16)
        limited.append(value < low or value > high)
        out.append(min(high, max(low, value)))
    return out, limited, info


# start, gain, interpolation

def start_symbol(p, x, phi_b):
    return (((x << 10) - phi_b + (1 << 15)) >> 16) & 0xFFFFFFFF


def gain(p, energy, level):
    k = bitlen(energy)
    a = (20 - k) // 2
    m = energy << (2 * a)
    y0 = rsq_table()[m >> 14]
    y1 = (y0 * (3 * 2 ** 50 - m * y0 * y0)) >> 51
    s = 0 if p.d == 128 else 1
    return min(2 ** 16 - 1, (level * y1 * 2 ** a) >> (13 + s))


def first_out(p, m0):
    return (2 * m0 + 6) // p.spb + 1


def beat_shift(p, m0, phi, g0):
    pos = 128 * m0 + ((phi + (1 << 8)) >> 9)
    return (pos >> 6) - 3 - p.spb * (g0 - 2), pos % 64


def interpolate(p, r, g_beat, shift, phase, gain_value, table):
    """one output beat: (4, LANES) of XI, XQ, YI, YQ from input beats g_beat - 2 .. g_beat"""
    lo = (g_beat - 2) * p.spb
    window = np.zeros((4, p.window), dtype=np.int64)
    src_lo, src_hi = max(0, lo), min(r.shape[1], lo + p.window)
    if src_hi > src_lo:
        window[:, src_lo - lo:src_hi - lo] = r[:, src_lo:src_hi]
    cg = (table[phase] * gain_value + (1 << 11)) >> 12
    lanes = np.arange(p.lanes)
    acc = np.zeros((4, p.lanes), dtype=np.int64)
    for t in range(p.taps):
        acc += cg[t] * window[:, shift + 2 * lanes + t]
    return np.clip((acc + (1 << 9)) >> 10, -512, 511)


def span_beats(p, t0, half, length):
    fb = (t0 - half - 2) // p.lanes
    lb = (t0 + half + 4) // p.lanes + -(-length // p.lanes)
    return fb, lb


def burst(p, r, t0, half_w, length, nibbles, thr, level, half, table=None, fields=None):
    """the whole result of one granted burst over samples r (4, N) counted from beat 0"""
    table = coef_table(p) if table is None else table
    count = -(-length // p.lanes)
    det = detect(p, r, 2 * (t0 - half_w), 2 * (t0 + half_w), nibbles, thr)
    res = dict(det=det, found=det["found"], t0=t0, length=length, beats=count)
    if det["found"]:
        first = det["peak"] // p.spb
        if fields is None:
            fields = {}
        for b in range(first - 1, first + count + 1):
            if b not in fields:
                fields[b] = tone_fields(p, r, b)
        phi, limited, info = phases(p, fields, first, count, half, det["x"])
        m0 = start_symbol(p, det["x"], phi[0])
        g = gain(p, det["energy"], level)
        offset = int(sat(((wrap_int(m0 - t0, 32)) << 8) + (phi[0] >> 8), p.off_w))
        res.update(first_beat=first, phi=phi, limited=limited, tone=info, m0=m0, gain=g,
                   offset=offset, metric=det["metric"], energy=det["energy"])
    else:
        res.update(first_beat=None, phi=[0] * count, limited=[False] * count, tone=None,
                   m0=t0 & 0xFFFFFFFF, gain=p.g_unity, offset=0, metric=0, energy=0)
    res["limit"] = any(res["limited"])
    res["drift"] = res["phi"][-1] - res["phi"][0]
    g0 = first_out(p, res["m0"])
    res["g0"] = g0
    out = []
    for j in range(count):
        sh, ph = beat_shift(p, res["m0"], res["phi"][j], g0)
        assert 0 <= sh <= p.shift_max, (sh, j)
        y = interpolate(p, r, g0 + j, sh, ph, res["gain"], table)
        if j == count - 1:
            y[:, length - (count - 1) * p.lanes:] = 0
        out.append(y)
    res["out"] = out
    return res
