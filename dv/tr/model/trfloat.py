import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import trref  # noqa: E402

# CORDIC gain after 16 steps, so that the tone rules compare the same quantities as the block
CORDIC_GAIN = float(np.prod(np.sqrt(1 + 2.0 ** (-2 * np.arange(16)))))


def wrap1(value):
    return (value + 0.5) % 1.0 - 0.5


def detect(p, r, first, last, nibbles, thr):
    r = np.asarray(r, dtype=float)
    x = r[0] + 1j * r[1]
    y = r[2] + 1j * r[3]
    scale = 2.0 ** p.z_shift
    z = np.zeros(len(x), dtype=complex)
    z[2:] = (np.conj(x[:-2]) * x[2:] + np.conj(y[:-2]) * y[2:]) / scale
    e = (np.abs(x) ** 2 + np.abs(y) ** 2) / scale
    vr, vi = trref.weights(nibbles)
    v = vr + 1j * vi
    cands = np.arange(first - 1, last + 2)
    c = np.zeros(len(cands), dtype=complex)
    energy = np.zeros(len(cands))
    for k in range(p.d):
        energy += e[cands + 2 * k]
        if k:
            c += np.conj(v[k - 1]) * z[cands + 2 * k]
    metric = np.abs(c) ** 2
    k = int(np.argmax(metric[1:-1]))
    pm, p0, pp = metric[k], metric[k + 1], metric[k + 2]
    en = energy[k + 1]
    found = p0 > 0 and p0 >= thr / 2.0 ** p.thr_frac * en * en
    den = 2 * (2 * p0 - pm - pp)
    u = 0.0 if den <= 0 else float(np.clip((pp - pm) / den, -0.5, 0.5))
    peak = first + k
    return dict(found=found, peak=peak, fine=u, x=(peak + u) / 2, metric=p0, energy=en)


def tone_sums(p, r, beat):
    r = np.asarray(r, dtype=float)
    lo = beat * p.spb
    seg = np.zeros((4, p.spb + 1))
    hi = min(r.shape[1], lo + p.spb + 1)
    seg[:, :hi - lo] = r[:, lo:hi]
    v = np.stack([seg[0] + 1j * seg[1], seg[2] + 1j * seg[3]])
    sign = np.where(np.arange(p.spb) % 2 == 0, 1.0, -1.0)
    a = v[:, :p.spb]
    b = v[:, 1:]
    s = np.einsum("n,in,jn->ij", sign, a, np.conj(a))
    prod = np.einsum("n,in,jn->ij", sign, a, np.conj(b))
    herm = (prod + prod.conj().T) / 2
    return s, herm, float(np.sum(np.abs(a) ** 2))


def phases(p, sums, first, count, half, x):
    """Phi of the burst beats in symbols, with limit flags and the rule taken"""
    last = first + count - 1
    pref = wrap1(x)
    out, limited, rules = [], [], []
    k_det = p.k_trace / 2.0 ** p.k_trace_frac
    k_weak = p.k_weak / 2.0 ** p.k_weak_frac
    for j in range(count):
        b = first + j
        s = sum(sums[q][0] for q in range(max(first, b - half), min(last, b + half) + 1))
        h = sum(sums[q][1] for q in range(max(first, b - half), min(last, b + half) + 1))
        area = sum(sums[q][2] for q in range(max(first, b - half), min(last, b + half) + 1))
        q = s + 1j * p.eta / 2.0 ** p.eta_frac * h
        t = np.trace(q)
        det = np.linalg.det(q)
        mt = CORDIC_GAIN * abs(t)
        md_term = k_det * CORDIC_GAIN * abs(det)
        strong = mt * mt >= md_term
        weak = mt * mt + md_term < k_weak * area * area
        pt = wrap1(np.angle(t) / (2 * np.pi))
        p1 = wrap1(np.angle(det) / (4 * np.pi))
        ref = pref if j == 0 else out[-1]
        if weak:
            pick = None
        elif strong:
            pick = pt
        else:
            pick = p1 if abs(wrap1(p1 - ref)) <= abs(wrap1(p1 + 0.5 - ref)) else wrap1(p1 + 0.5)
        rules.append("weak" if weak else "trace" if strong else "det")
        if j == 0:
            out.append(ref if pick is None else pick)
            limited.append(False)
            continue
        if pick is None:
            out.append(out[-1])
            limited.append(False)
            continue
        value = out[-1] + wrap1(pick - out[-1])
        low, high = out[0] - 1.0, out[0] + 1.0
        limited.append(value < low or value > high)
        out.append(min(high, max(low, value)))
    return out, limited, rules


def burst(p, r, t0, half_w, length, nibbles, thr, level, half):
    """found, start symbol, phase of each output beat (symbols) and gain"""
    count = -(-length // p.lanes)
    det = detect(p, r, 2 * (t0 - half_w), 2 * (t0 + half_w), nibbles, thr)
    res = dict(det=det, found=det["found"])
    if not det["found"]:
        res.update(m0=t0, phi=[0.0] * count, gain=1.0, rules=None)
        return res
    first = det["peak"] // p.spb
    sums = {b: tone_sums(p, r, b) for b in range(first, first + count)}
    phi, limited, rules = phases(p, sums, first, count, half, det["x"])
    m0 = int(math.floor(det["x"] - phi[0] + 0.5))
    gain = level * math.sqrt(p.d / 128) / math.sqrt(det["energy"])
    res.update(m0=m0, phi=phi, limited=limited, rules=rules, gain=gain, first_beat=first)
    return res
