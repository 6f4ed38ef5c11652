"""Beats, decisions and expected queue entries for the bcr_tr_timing testbench.

The expected descriptors and phase entries come from the sections Clock tone,
Smoothing, phase and drift, and Start symbol, position and gain of the
Bursa-TR interface specification, computed here with Python integers. The
stimulus is a QPSK signal at two samples per symbol, shaped by a raised
cosine, with a fractional delay, a sampling clock offset and, for the
determinant case, a differential delay between two orthogonal polarization
states.
"""

import argparse
import math
import sys

import numpy as np

SYM_MAX = 511
SYM_MIN = -512
DET_PIPE = 14
ENGINE_LAG_EXTRA = 2
ANG_W = 24
ITERS = 16
NORM_W = 20
ETA = 4096
DET_SHIFT = 21
CORDIC_IN_W = 24
K_TRACE = 26
K_TRACE_FRAC = 4
K_WEAK = 16
OFF_W = 18
G_UNITY = 4096
SEQ_W = 8
LANES_NOW = [64]


class Params:
    def __init__(self, lanes, d, w_max):
        self.lanes = lanes
        self.d = d
        self.w_max = w_max
        self.spb = 2 * lanes
        self.lookahead = -(-(2 * d - 2) // self.spb)
        self.win_beats = -(-(4 * w_max) // self.spb)
        self.engine_lag = self.win_beats + self.lookahead + DET_PIPE + ENGINE_LAG_EXTRA
        self.shift_max = 3 * self.spb - (2 * lanes + 6)
        self.e_w = 12 + int(math.log2(d))
        self.c_w = 12 + 2 + int(math.log2(d))


# ---------------------------------------------------------------- arithmetic

def bitlen(value):
    return int(value).bit_length()


def sat(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap16(value):
    return signed(value, 16)


ATAN = [round(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << ANG_W)) for i in range(ITERS)]


def cordic(x, y):
    """Vectoring CORDIC of the Bursa-CR interface specification (Angles)."""
    if x < 0:
        x, y, a = -x, -y, 1 << (ANG_W - 1)
    else:
        a = 0
    for i in range(ITERS):
        if y < 0:
            x, y, a = x - (y >> i), y + (x >> i), a - ATAN[i]
        else:
            x, y, a = x + (y >> i), y - (x >> i), a + ATAN[i]
    return x, a % (1 << ANG_W)


def rsq_table():
    table = [0] * 64
    for i in range(16, 64):
        table[i] = math.floor((1 << 25) / math.sqrt((i + 0.5) * (1 << 14)) + 0.5)
    return table


RSQ = rsq_table()


def gain(energy, level, d):
    k = bitlen(energy)
    a = (20 - k) // 2
    m = energy << (2 * a)
    assert (1 << 18) <= m < (1 << 20)
    y0 = RSQ[m >> 14]
    y1 = (y0 * (3 * (1 << 50) - m * y0 * y0)) >> 51
    s = 0 if d == 128 else 1
    return min((1 << 16) - 1, (level * y1 * (1 << a)) >> (13 + s))


# ---------------------------------------------------------------- clock tone

def tones(xs, ys, spb):
    """Ten sums of every beat but the last, xs and ys as (beats * spb, 2) arrays."""
    xi, xq = xs[:, 0], xs[:, 1]
    yi, yq = ys[:, 0], ys[:, 1]
    count = len(xi) // spb - 1
    n = np.arange(count * spb)
    sign = np.where(n % 2 == 0, 1, -1)
    even = (n % 2 == 0)
    nxt = n + 1
    p_x = xi[n] ** 2 + xq[n] ** 2
    p_y = yi[n] ** 2 + yq[n] ** 2
    s12r = sign * (xi[n] * yi[n] + xq[n] * yq[n])
    s12i = sign * (xq[n] * yi[n] - xi[n] * yq[n])
    h11 = sign * (xi[n] * xi[nxt] + xq[n] * xq[nxt])
    h22 = sign * (yi[n] * yi[nxt] + yq[n] * yq[nxt])
    # x(n) conj y(n+1) + x(n+1) conj y(n)
    h12r = sign * (xi[n] * yi[nxt] + xq[n] * yq[nxt] + xi[nxt] * yi[n] + xq[nxt] * yq[n])
    h12i = sign * (xq[n] * yi[nxt] - xi[n] * yq[nxt] + xq[nxt] * yi[n] - xi[nxt] * yq[n])

    def per_beat(values):
        return values.reshape(count, spb).sum(axis=1)

    fields = [
        per_beat(np.where(even, p_x, 0)), per_beat(np.where(even, 0, p_x)),
        per_beat(np.where(even, p_y, 0)), per_beat(np.where(even, 0, p_y)),
        per_beat(s12r), per_beat(s12i), per_beat(h11), per_beat(h22),
        per_beat(h12r), per_beat(h12i),
    ]
    return [[int(f[b]) for f in fields] for b in range(count)]


# ---------------------------------------------------------------- burst model

def beat_phase(window):
    """Trace, determinant and tests of one smoothed beat."""
    s11e, s11o, s22e, s22o, s12r, s12i, h11, h22, h12r, h12i = window
    a_sum = s11e + s11o + s22e + s22o
    sh = max(0, bitlen(a_sum) - NORM_W)
    s11 = (s11e - s11o) >> sh
    s22 = (s22e - s22o) >> sh
    a = s12r >> sh
    b = s12i >> sh
    an = a_sum >> sh
    e11 = (ETA * (h11 >> sh) + (1 << 11)) >> 12
    e22 = (ETA * (h22 >> sh) + (1 << 11)) >> 12
    c = (ETA * (h12r >> sh) + (1 << 12)) >> 13
    d = (ETA * (h12i >> sh) + (1 << 12)) >> 13
    t_re = s11 + s22
    t_im = e11 + e22
    det_re = s11 * s22 - e11 * e22 - a * a - b * b + c * c + d * d
    det_im = s11 * e22 + e11 * s22 - 2 * a * c - 2 * b * d
    det_re = sat(det_re >> DET_SHIFT, CORDIC_IN_W)
    det_im = sat(det_im >> DET_SHIFT, CORDIC_IN_W)
    mt, at = cordic(t_re, t_im)
    md, ad = cordic(det_re, det_im)
    k_term = K_TRACE * md * (1 << (DET_SHIFT - K_TRACE_FRAC))
    strong = mt * mt >= k_term
    weak = mt * mt + k_term < (K_WEAK * an * an) >> 16
    pt = signed((at % (1 << 24)) >> 8, 16)
    p1 = signed((ad % (1 << 24)) >> 9, 16)
    p2 = signed(p1 + (1 << 15), 16)
    return strong, weak, pt, p1, p2


def nearer(p1, p2, ref, stats):
    if abs(wrap16(p1 - ref)) <= abs(wrap16(p2 - ref)):
        return p1
    stats["det_p2"] += 1
    return p2


def burst_model(p, tone, dec, stats):
    """Descriptor and phase entries of one decision."""
    lanes, spb = p.lanes, p.spb
    length = dec["len"]
    jcount = -(-length // lanes)
    half = dec["half"]
    found = dec["found"]
    t0 = dec["t0"]
    if found:
        first = dec["peak"] // spb
    else:
        first = (2 * t0) // spb
    phis = []
    limits = []
    if found:
        x = 32 * dec["peak"] + dec["fine"]
        pref = signed((x % 64) << 10, 16)
        flag = False
        for b in range(first, first + jcount):
            lo = max(b - half, first)
            hi = min(b + half, first + jcount - 1)
            window = [sum(tone[k][f] for k in range(lo, hi + 1)) for f in range(10)]
            strong, weak, pt, p1, p2 = beat_phase(window)
            case = "strong" if strong and not weak else "weak" if weak else "det"
            stats[case] += 1
            if b == first:
                stats["first_" + case] += 1
                if weak:
                    phi = pref
                elif strong:
                    phi = pt
                else:
                    phi = nearer(p1, p2, pref, stats)
                phi_b = phi
            else:
                prev = phis[-1]
                if weak:
                    phi = prev
                else:
                    pick = pt if strong else nearer(p1, p2, prev, stats)
                    phi = prev + wrap16(pick - prev)
                    if phi < phi_b - (1 << 16):
                        phi = phi_b - (1 << 16)
                        flag = True
                        stats["limit_low"] += 1
                    elif phi > phi_b + (1 << 16):
                        phi = phi_b + (1 << 16)
                        flag = True
                        stats["limit_high"] += 1
            phis.append(phi)
            limits.append(flag)
        m0 = (((x << 10) - phis[0] + (1 << 15)) >> 16) % (1 << 32)
        g = gain(dec["energy"], dec["level"], p.d)
    else:
        phis = [0] * jcount
        limits = [False] * jcount
        m0 = t0
        g = G_UNITY
    phi_b = phis[0]
    g0 = (2 * m0 + 6) // spb + 1
    entries = []
    for j in range(jcount):
        pos = 128 * m0 + ((phis[j] + (1 << 8)) >> 9)
        ph = pos % 64
        shift = (pos >> 6) - 3 - spb * (g0 - 2)
        assert 0 <= shift <= p.shift_max, shift
        entries.append({
            "shift": shift, "phase": ph, "drift": phis[j] - phi_b,
            "limit": int(limits[j]), "last": int(j == jcount - 1),
        })
    offset = sat(((signed(m0 - t0, 32)) << 8) + (phi_b >> 8), OFF_W)
    desc = {
        "seq": dec["seq"], "src": dec["src"], "found": found, "offset": offset,
        "phase": phi_b & 0xFFFF, "metric": dec["metric"] if found else 0,
        "energy": dec["energy"] if found else 0, "gain": g,
        "first_out": g0 % (1 << (32 - int(math.log2(lanes)))), "len": length,
        "first": first, "beats": jcount,
    }
    return desc, entries


# ---------------------------------------------------------------- stimulus

def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t)
    denom = 1.0 - (2.0 * beta * t) ** 2
    near = np.abs(denom) < 1e-8
    safe = np.where(near, 1.0, denom)
    out = out * np.where(near, np.pi / 4.0, np.cos(np.pi * beta * t) / safe)
    return out


def shaped(symbols, times, beta, span=10):
    """Sum of raised-cosine pulses of symbols (index = symbol time) at the given times."""
    out = np.zeros(len(times), dtype=complex)
    base = np.floor(times).astype(int)
    for k in range(-span, span + 1):
        idx = base + k
        ok = (idx >= 0) & (idx < len(symbols))
        sym = np.where(ok, symbols[np.clip(idx, 0, len(symbols) - 1)], 0)
        out += sym * raised_cosine(times - idx, beta)
    return out


def qpsk(rng, count):
    return ((2 * rng.integers(0, 2, count) - 1) + 1j * (2 * rng.integers(0, 2, count) - 1)) / math.sqrt(2)


def quantize(values):
    return np.clip(np.rint(values), SYM_MIN, SYM_MAX).astype(np.int64)


def make_signal(rng, p, beats, bursts, noise_rms):
    """Samples of both polarizations; every burst carries its own channel."""
    count = beats * p.spb
    xs = rng.standard_normal((count, 2)) * noise_rms
    ys = rng.standard_normal((count, 2)) * noise_rms
    for burst in bursts:
        kind = burst["kind"]
        if kind == "noise":
            continue
        start = burst["start_sample"]
        stop = min(count, start + 2 * burst["symbols"] + 2 * 12)
        n = np.arange(start, stop)
        nsym = burst["symbols"] + 30
        s1 = qpsk(rng, nsym)
        s2 = qpsk(rng, nsym)
        # symbol time of each sample, with the fractional delay and the clock offset
        rel = (n - start) / 2.0
        times = rel * (1.0 + burst["sco"]) + burst["delay"] + 10
        amp = burst["amp"]
        if kind == "cw":
            # an unmodulated carrier has a constant envelope, so no clock tone
            turn = 2 * np.pi * burst["cw"] * (n - start)
            vx = np.exp(1j * turn) / math.sqrt(2)
            vy = np.exp(1j * (turn + 1.0)) / math.sqrt(2)
        elif kind == "dgd":
            u1 = shaped(s1, times, burst["beta"])
            u2 = shaped(s2, times - burst["dgd"], burst["beta"])
            rot = burst["rot"]
            vx = (u1 * math.cos(rot) - u2 * math.sin(rot))
            vy = (u1 * math.sin(rot) + u2 * math.cos(rot))
        else:
            vx = shaped(s1, times, burst["beta"])
            vy = shaped(s2, times, burst["beta"]) if kind == "dual" else 0.3 * vx
        fade = np.ones(len(n))
        ramp = min(8, len(n))
        fade[:ramp] = np.linspace(0.2, 1.0, ramp)
        xs[n, 0] += amp * fade * vx.real
        xs[n, 1] += amp * fade * vx.imag
        ys[n, 0] += amp * fade * np.real(vy)
        ys[n, 1] += amp * fade * np.imag(vy)
    return quantize(xs), quantize(ys)


# ---------------------------------------------------------------- schedules

def plan_bursts(rng, p, mode, count, first_beat):
    """Burst plans in beat order, each with its channel and its decision."""
    plans = []
    beat = first_beat
    for index in range(count):
        plan = {"index": index}
        kind = mode["kinds"][index % len(mode["kinds"])]
        jcount = mode["beats"](rng, index)
        plan["len"] = int(max(p.d if mode.get("legal_len", True) else 1,
                              (jcount - 1) * p.lanes + int(rng.integers(1, p.lanes + 1))))
        plan["len"] = min(plan["len"], jcount * p.lanes)
        if mode.get("one_beat") and index % 3 == 0:
            plan["len"] = int(rng.integers(1, p.lanes + 1))
        jcount = -(-plan["len"] // p.lanes)
        found = kind != "notfound"
        plan["found"] = int(found)
        plan["kind"] = {"notfound": "noise", "weak": "cw"}.get(kind, kind)
        plan["half"] = int(mode["half"](rng, index))
        plan["w"] = int(rng.integers(1, p.w_max + 1))
        plan["level"] = int(rng.integers(1, 512))
        plan["seq"] = index % (1 << SEQ_W)
        plan["src"] = int(rng.integers(0, 256))
        # first beat of the burst and its window's last candidate beat
        if found:
            peak = beat * p.spb + int(rng.integers(0, p.spb))
            plan["peak"] = peak
            plan["fine"] = int(rng.integers(-16, 17))
            plan["t0"] = max(1, peak // 2 + int(rng.integers(-plan["w"], plan["w"] + 1)))
            plan["metric"] = int(rng.integers(1, 1 << min(40, 2 * p.c_w - 1)))
            plan["energy"] = int(rng.integers(1, 1 << p.e_w))
            if index % 4 == 1:
                plan["energy"] = int(rng.integers(1, 64))
        else:
            t0 = beat * p.lanes + int(rng.integers(0, p.lanes))
            plan["t0"] = t0
            plan["peak"] = int(rng.integers(0, 1 << 33))
            plan["fine"] = int(rng.integers(-16, 17))
            plan["metric"] = 0
            plan["energy"] = int(rng.integers(0, 1 << p.e_w))
        plan["first"] = beat
        where = mode["window_end"](rng, index)
        if where == "late":
            last_cand = beat + p.win_beats
        elif where == "early":
            last_cand = beat
        else:
            last_cand = beat + int(rng.integers(0, p.win_beats + 1))
        latest = last_cand + p.lookahead + DET_PIPE
        earliest = last_cand + 1
        if mode.get("dec_latest", False) or where == "late":
            plan["dec_cycle"] = latest
        else:
            plan["dec_cycle"] = int(rng.integers(earliest, latest + 1))
        plan["last_cand"] = last_cand
        plan["beats"] = jcount
        # channel
        plan["symbols"] = plan["len"] + 2 * p.lanes
        plan["start_sample"] = max(0, beat * p.spb - 2 * p.lanes)
        plan["delay"] = float(rng.uniform(0, 1))
        plan["sco"] = float(mode["sco"](rng, index))
        plan["beta"] = float(rng.uniform(0.5, 1.0))
        plan["cw"] = float(rng.uniform(-0.01, 0.01))
        plan["amp"] = float(rng.uniform(90, 180))
        plan["dgd"] = 0.5
        plan["rot"] = math.pi / 4
        plans.append(plan)
        gap = mode["gap"](rng, index)
        beat = beat + jcount + 3 + gap
    # decisions leave the detector in order, one a cycle
    last = -1
    for plan in plans:
        plan["dec_cycle"] = max(plan["dec_cycle"], last + 1)
        latest = plan["last_cand"] + p.lookahead + DET_PIPE
        assert plan["dec_cycle"] <= latest, "decisions cannot be ordered within the budget"
        last = plan["dec_cycle"]
    return plans, beat


MODES = {
    "mixed": {
        "kinds": ["dual", "dgd", "single", "notfound", "weak", "dual"],
        "beats": lambda rng, i: int(rng.integers(2, 12)),
        "half": lambda rng, i: int(rng.integers(1, 9)),
        "window_end": lambda rng, i: ["late", "early", "any"][i % 3],
        "sco": lambda rng, i: float(rng.uniform(-3e-4, 3e-4)),
        "gap": lambda rng, i: int(rng.integers(0, 6)),
    },
    "cases": {
        "kinds": ["dual", "dgd", "weak", "single", "dgd", "dual"],
        "beats": lambda rng, i: int(rng.integers(6, 16)),
        "half": lambda rng, i: [1, 8][i % 2],
        "window_end": lambda rng, i: ["late", "early"][i % 2],
        "sco": lambda rng, i: float(rng.uniform(-2e-4, 2e-4)),
        "gap": lambda rng, i: int(rng.integers(2, 8)),
    },
    "drift": {
        "kinds": ["dual", "single"],
        "beats": lambda rng, i: 40,
        "half": lambda rng, i: [1, 8, 4, 2][i % 4],
        "window_end": lambda rng, i: "any",
        "sco": lambda rng, i: [1, -1][i % 2] * 0.06 / LANES_NOW[0] * float(rng.uniform(0.9, 1.1)),
        "gap": lambda rng, i: 4,
    },
    "b2b": {
        "kinds": ["dual", "notfound", "dgd", "dual", "weak"],
        "beats": lambda rng, i: int(rng.integers(1, 4)),
        "half": lambda rng, i: int(rng.integers(1, 9)),
        "window_end": lambda rng, i: "late",
        "sco": lambda rng, i: 0.0,
        "gap": lambda rng, i: 0,
        "one_beat": True,
        "dec_latest": True,
    },
    "notfound": {
        "kinds": ["notfound", "dual", "notfound"],
        "beats": lambda rng, i: int(rng.integers(1, 6)),
        "half": lambda rng, i: int(rng.integers(1, 9)),
        "window_end": lambda rng, i: "any",
        "sco": lambda rng, i: 0.0,
        "gap": lambda rng, i: int(rng.integers(0, 4)),
        "one_beat": True,
    },
}


def segment(rng, p, mode, count, first_beat, cut_burst, stats, reset_cycles):
    plans, end_beat = plan_bursts(rng, p, mode, count, first_beat)
    beats = end_beat + p.engine_lag + 40
    noise = float(rng.uniform(2, 8))
    xs, ys = make_signal(rng, p, beats + 1, plans, noise)
    tone = tones(xs, ys, p.spb)
    decs = []
    expected = []
    for plan in plans:
        dec = {
            "seq": plan["seq"], "src": plan["src"], "t0": plan["t0"], "len": plan["len"],
            "w": plan["w"], "found": plan["found"], "peak": plan["peak"], "fine": plan["fine"],
            "metric": plan["metric"], "energy": plan["energy"], "half": plan["half"],
            "level": plan["level"], "cycle": plan["dec_cycle"],
        }
        decs.append(dec)
        desc, entries = burst_model(p, tone, dec, stats)
        expected.append((desc, entries))
    # a reset in the middle of a burst's engine run cuts the segment there
    if cut_burst is not None:
        plan = plans[cut_burst]
        cut = plan["first"] + p.engine_lag + plan["beats"] // 2 + 3
    else:
        cut = beats + 2
    return {
        "reset": reset_cycles, "beats": beats, "cut": cut, "xs": xs, "ys": ys,
        "decs": decs, "expected": expected,
    }


def write(path, p, segments):
    with open(path, "w") as out:
        out.write(f"{p.lanes} {p.d} {p.w_max} {len(segments)}\n")
        for seg in segments:
            nexp = sum(len(e) for _, e in seg["expected"])
            out.write(f"{seg['reset']} {seg['beats']} {seg['cut']} {len(seg['decs'])} "
                      f"{len(seg['expected'])} {nexp}\n")
            xs, ys = seg["xs"], seg["ys"]
            for b in range(seg["beats"]):
                lo = b * p.spb
                rows = np.stack([xs[lo:lo + p.spb, 0], xs[lo:lo + p.spb, 1],
                                 ys[lo:lo + p.spb, 0], ys[lo:lo + p.spb, 1]], axis=1)
                out.write(" ".join(str(int(v)) for v in rows.reshape(-1)) + "\n")
            for d in seg["decs"]:
                out.write(f"{d['cycle']} {d['seq']} {d['src']} {d['t0']} {d['len']} {d['w']} "
                          f"{d['found']} {d['peak']} {d['fine']} {d['metric']} {d['energy']} "
                          f"{d['half']} {d['level']}\n")
            for desc, entries in seg["expected"]:
                out.write(f"{desc['seq']} {desc['src']} {desc['found']} {desc['offset']} "
                          f"{desc['phase']} {desc['metric']} {desc['energy']} {desc['gain']} "
                          f"{desc['first_out']} {desc['len']} {desc['first']} {desc['beats']}\n")
                for e in entries:
                    out.write(f"{e['shift']} {e['phase']} {e['drift']} {e['limit']} {e['last']}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("mode", choices=sorted(MODES))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--d", type=int, default=128)
    parser.add_argument("--w-max", type=int, default=128)
    parser.add_argument("--bursts", type=int, default=8)
    parser.add_argument("--segments", type=int, default=1)
    parser.add_argument("--cut", action="store_true",
                        help="reset in the middle of a burst of every segment but the last")
    parser.add_argument("--need", default="",
                        help="comma-separated cases that must occur: strong, det, weak, their "
                             "first-beat forms first_strong, first_det, first_weak, det_p2, limit_low, "
                             "limit_high")
    args = parser.parse_args()

    p = Params(args.lanes, args.d, args.w_max)
    LANES_NOW[0] = args.lanes
    rng = np.random.default_rng(args.seed)
    mode = MODES[args.mode]
    stats = {"strong": 0, "det": 0, "weak": 0, "first_strong": 0, "first_det": 0, "first_weak": 0,
             "det_p2": 0, "limit_low": 0, "limit_high": 0}
    segments = []
    for index in range(args.segments):
        cut_burst = None
        if args.cut and index < args.segments - 1:
            cut_burst = args.bursts // 2
        first_beat = 3 + int(rng.integers(0, 3))
        segments.append(segment(rng, p, mode, args.bursts, first_beat, cut_burst, stats,
                                int(rng.integers(1, 5))))
    write(args.out, p, segments)
    print(" ".join(f"{k}={v}" for k, v in stats.items()))
    for need in filter(None, args.need.split(",")):
        if stats[need] == 0:
            print(f"vectors: no beat of case {need}", file=sys.stderr)
            sys.exit(1)


if __name__ == "__main__":
    main()
