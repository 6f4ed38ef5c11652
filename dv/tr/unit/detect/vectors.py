"""Beats, windows and expected decisions for the bcr_tr_detect testbench.

The expected decisions follow the Detection section of the Bursa-TR interface specification:
Z and e of every sample, C, E and P of every candidate, the peak, the threshold test and the
fine offset. The stimulus is synthetic: QPSK symbols at two samples per symbol by linear
interpolation, a random Jones matrix and carrier phase, Gaussian noise and 10-bit clipping.
"""

import argparse
from pathlib import Path

import numpy as np

SYM_MIN = -512
SYM_MAX = 511
Z_SHIFT = 9
Z_MAX = 2047
Z_MIN = -2048
THR_FRAC = 16
FINE_FRAC = 5
THR_RESET = 0x1800
SPAN_GAP = 3
NOMINAL = 128.0
DET_PIPE = 14


class Build:
    def __init__(self, lanes, d):
        self.lanes = lanes
        self.d = d
        self.spb = 2 * lanes
        self.look = -(-(2 * d - 2) // self.spb)
        self.beat_idx_w = 32 - (lanes.bit_length() - 1)


# reference model of the Detection section

def weights(nibbles):
    bits = [(nibbles >> b) & 1 for b in range(4)]
    dx = (1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])
    dy = (1 - 2 * bits[2]) + 1j * (1 - 2 * bits[3])
    v = (np.conj(dx[:-1]) * dx[1:] + np.conj(dy[:-1]) * dy[1:]) / 2
    return np.rint(v.real).astype(np.int64), np.rint(v.imag).astype(np.int64)


def products(samples):
    """Z and e of every sample; Z of samples 0 and 1 is left at zero, no window reads it."""
    xr, xi, yr, yi = (samples[p].astype(np.int64) for p in range(4))
    count = xr.size
    z_re = np.zeros(count, dtype=np.int64)
    z_im = np.zeros(count, dtype=np.int64)
    # conj(r(n-2)) r(n) of both polarizations
    re = xr[:-2] * xr[2:] + xi[:-2] * xi[2:] + yr[:-2] * yr[2:] + yi[:-2] * yi[2:]
    im = xr[:-2] * xi[2:] - xi[:-2] * xr[2:] + yr[:-2] * yi[2:] - yi[:-2] * yr[2:]
    half = 1 << (Z_SHIFT - 1)
    z_re[2:] = np.clip((re + half) >> Z_SHIFT, Z_MIN, Z_MAX)
    z_im[2:] = np.clip((im + half) >> Z_SHIFT, Z_MIN, Z_MAX)
    e = (xr * xr + xi * xi + yr * yr + yi * yi + half) >> Z_SHIFT
    return z_re, z_im, e


def metrics(z_re, z_im, e, vr, vi, cands, d):
    k = np.arange(1, d)
    idx = cands[:, None] + 2 * k[None, :]
    zr = z_re[idx]
    zi = z_im[idx]
    c_re = (vr[None, :] * zr + vi[None, :] * zi).sum(axis=1)
    c_im = (vr[None, :] * zi - vi[None, :] * zr).sum(axis=1)
    energy = e[cands[:, None] + 2 * np.arange(d)[None, :]].sum(axis=1)
    return c_re * c_re + c_im * c_im, energy


def decide(z_re, z_im, e, nibbles, first, last, thr, d):
    vr, vi = weights(nibbles)
    cands = np.arange(first - 1, last + 2)
    p, energy = metrics(z_re, z_im, e, vr, vi, cands, d)
    inside = p[1:-1]
    best = int(np.argmax(inside))
    peak = first + best
    p_peak = int(inside[best])
    p_before = int(p[best])
    p_after = int(p[best + 2])
    e_peak = int(energy[best + 1])
    found = p_peak > 0 and (p_peak << THR_FRAC) >= thr * e_peak * e_peak
    num = p_after - p_before
    den = 2 * (2 * p_peak - p_before - p_after)
    if den <= 0:
        fine = 0
    else:
        fine = int(np.sign(num)) * min(1 << (FINE_FRAC - 1), (abs(num) << FINE_FRAC) // den)
    return dict(found=int(found), peak=peak, fine=fine, metric=p_peak, energy=e_peak,
                count=int(np.sum(inside == p_peak)))


# stimulus

def qpsk(rng, count):
    return ((1 - 2 * rng.integers(0, 2, count)) + 1j * (1 - 2 * rng.integers(0, 2, count)))


def pattern_symbols(nibbles):
    bits = [(nibbles >> b) & 1 for b in range(4)]
    return np.stack([(1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1]),
                     (1 - 2 * bits[2]) + 1j * (1 - 2 * bits[3])])


def jones(rng):
    theta = rng.uniform(0, np.pi / 2)
    phi = rng.uniform(0, 2 * np.pi, 2)
    return np.array([[np.cos(theta) * np.exp(1j * phi[0]), -np.sin(theta)],
                     [np.sin(theta), np.cos(theta) * np.exp(-1j * phi[0])]]) * np.exp(1j * phi[1])


def place(signal, symbols, start):
    """Adds symbols at times start, start + 1, ... (in symbols) at two samples per symbol,
    linearly interpolated."""
    count = symbols.shape[1]
    first = max(0, int(np.floor(2 * (start - 1))))
    last = min(signal.shape[1], int(np.ceil(2 * (start + count))) + 1)
    n = np.arange(first, last)
    t = n / 2 - start
    low = np.floor(t).astype(np.int64)
    frac = t - low
    for offset, weight in ((0, 1 - frac), (1, frac)):
        m = low + offset
        ok = (m >= 0) & (m < count)
        signal[:, n[ok]] += symbols[:, m[ok]] * weight[ok]


def quantize(signal):
    out = np.zeros((4, signal.shape[1]), dtype=np.int64)
    for pol in range(2):
        out[2 * pol] = np.clip(np.rint(signal[pol].real), SYM_MIN, SYM_MAX)
        out[2 * pol + 1] = np.clip(np.rint(signal[pol].imag), SYM_MIN, SYM_MAX)
    return out


# windows and segments

def spec(rng, build, **kw):
    w = dict(kind="burst", w=int(rng.integers(1, 4 * build.lanes // 2 + 1)), length=build.d,
             off=None, level=0.0, snr=20.0, thr=THR_RESET, half=int(rng.integers(1, 9)),
             out_level=int(rng.integers(1, 512)),
             nibbles=rng.integers(0, 16, build.d).astype(np.int64), gap=SPAN_GAP, align=None,
             period=5, mix=True, value=0)
    w.update(kw)
    w["w"] = min(w["w"], build.w_max)
    return w


def lay_out(rng, build, specs, start_beat=3, cut=None):
    """Places the windows of one segment after reset, returns the segment."""
    lanes, spb = build.lanes, build.spb
    fb_min = start_beat
    windows = []
    for s in specs:
        w = s["w"]
        extra = int(rng.integers(0, lanes)) if s["align"] is None else 0
        t0 = lanes * fb_min + w + 2 + extra
        off = s["off"]
        if off is None:
            off = float(rng.uniform(-w, w))
        if s["align"] is not None:
            # the burst's first sample lands on sample align of a beat
            t0 = lanes * fb_min + w + 2
            for _ in range(lanes):
                if int(round(2 * (t0 + off))) % spb == s["align"]:
                    break
                t0 += 1
            else:
                raise SystemExit(f"offset {off} cannot reach sample {s['align']} of a beat")
        fb = (t0 - w - 2) // lanes
        lb = (t0 + w + 4) // lanes + -(-s["length"] // lanes)
        windows.append(dict(s, t0=t0, off=off, fb=fb, lb=lb))
        fb_min = lb + s["gap"]
    nb = windows[-1]["lb"] + build.look + DET_PIPE + 4 if cut is None else cut
    count = nb * spb + 2 * build.d + spb
    signal = np.zeros((2, count), dtype=complex)
    for win in windows:
        amp = NOMINAL * 10 ** (win["level"] / 20)
        lo = win["fb"] * spb
        hi = min(count, (win["lb"] + 1) * spb)
        if win["kind"] in ("burst", "noise") and win["snr"] is not None:
            sigma = amp / 10 ** (win["snr"] / 20)
            if win["kind"] == "noise":
                sigma = amp
            signal[:, lo:hi] += sigma * (rng.standard_normal((2, hi - lo))
                                         + 1j * rng.standard_normal((2, hi - lo)))
        if win["kind"] == "burst":
            symbols = np.concatenate([pattern_symbols(win["nibbles"]),
                                      np.stack([qpsk(rng, win["length"] - build.d)
                                                for _ in range(2)])], axis=1)
            mix = jones(rng) if win["mix"] else np.eye(2)
            place(signal, amp * (mix @ symbols), win["t0"] + win["off"])
        elif win["kind"] == "tie":
            period = np.stack([qpsk(rng, win["period"]) for _ in range(2)])
            reps = -(-(hi - lo) // (2 * win["period"])) + 2
            symbols = np.tile(period, reps)
            place(signal, amp * symbols, lo / 2 - 1)
        elif win["kind"] == "const":
            signal[:, lo:hi] = win["value"] * (1 + 1j)
    return dict(nb=nb, samples=quantize(signal), windows=windows)


def expect(build, segment):
    samples = segment["samples"]
    z_re, z_im, e = products(samples)
    for win in segment["windows"]:
        first = 2 * (win["t0"] - win["w"])
        last = 2 * (win["t0"] + win["w"])
        c = last // build.spb
        win["deadline"] = c + build.look + DET_PIPE
        win["expected"] = int(win["deadline"] < segment["nb"])
        if segment["nb"] - 1 <= win["deadline"] <= segment["nb"] + 1:
            raise SystemExit("a decision would leave next to the reset")
        win["result"] = decide(z_re, z_im, e, win["nibbles"], first, last, win["thr"], build.d)


# test kinds

def edges(rng, build):
    specs = []
    w_max = build.w_max
    # bursts at the first and last candidate
    specs.append(spec(rng, build, w=w_max, off=-w_max, snr=25.0))
    specs.append(spec(rng, build, w=w_max, off=w_max, snr=25.0))
    specs.append(spec(rng, build, w=3, off=-3.0, snr=None))
    specs.append(spec(rng, build, w=3, off=3.0, snr=None))
    # peaks on the first and last sample of a beat, even and odd
    for align, frac in ((0, 0.2), (build.spb - 1, 0.65), (1, 0.35), (build.spb - 2, -0.2),
                        (0, -0.15), (build.spb - 1, 0.4)):
        specs.append(spec(rng, build, w=8, off=frac + 2, align=align, snr=30.0))
        specs.append(spec(rng, build, w=8, off=frac - 3, align=align, snr=None))
    # odd and even peaks off the boundaries
    for frac in (0.25, 0.5, 0.75, 0.0):
        specs.append(spec(rng, build, w=6, off=frac + 1, snr=20.0))
    # no signal, and equal metrics everywhere or periodically
    specs.append(spec(rng, build, kind="zeros", w=5))
    specs.append(spec(rng, build, kind="tie", w=12, snr=None))
    specs.append(spec(rng, build, kind="tie", w=20, snr=None, period=3))
    specs.append(spec(rng, build, kind="tie", w=7, snr=None, nibbles=np.zeros(build.d, np.int64)))
    return [lay_out(rng, build, specs)]


def levels(rng, build):
    specs = []
    for level in (-12.0, 0.0, 6.0, 12.0, 14.0):
        for snr in (6.0, 12.0, None):
            specs.append(spec(rng, build, level=level, snr=snr))
    for level in (-12.0, 0.0, 12.0):
        specs.append(spec(rng, build, kind="noise", level=level))
    specs.append(spec(rng, build, kind="zeros"))
    # hard clipping, so that Z saturates where both polarizations sit at -512 two samples apart
    for run in (1, 4, 8):
        nibbles = rng.integers(0, 16, build.d).astype(np.int64)
        nibbles[rng.random(build.d) < 0.6] = 0xF
        nibbles = np.repeat(nibbles[::run], run)[:build.d]
        specs.append(spec(rng, build, level=24.0, snr=None, mix=False, nibbles=nibbles))
    # P 2^16 equal to THR E^2: a constant input and a pattern with m weights of 2 and the rest
    # zero give |C| = 2 m Z and E = D e with Z = e
    for m, delta in ((8, 0), (8, 1), (8, -1), (3, 0), (1, 0)):
        pick = rng.permutation(build.d - 1)[:m]
        nibbles = np.zeros(build.d, dtype=np.int64)
        flip = np.ones(build.d - 1, dtype=bool)
        flip[pick] = False
        for k in range(1, build.d):
            nibbles[k] = nibbles[k - 1] ^ (0b1100 if flip[k - 1] else 0)
        thr = 4 * m * m * (1 << THR_FRAC) // (build.d * build.d) + delta
        specs.append(spec(rng, build, kind="const", value=int(rng.integers(20, 200)),
                          nibbles=nibbles, thr=thr))
    # threshold ends
    specs.append(spec(rng, build, thr=0, snr=6.0))
    specs.append(spec(rng, build, thr=0xFFFF, snr=30.0))
    specs.append(spec(rng, build, thr=0, kind="zeros"))
    return [lay_out(rng, build, specs)]


def back_to_back(rng, build, count):
    specs = []
    for _ in range(count):
        w = int(rng.choice([1, 2, 5, build.w_max]))
        specs.append(spec(rng, build, w=w, length=build.d, snr=float(rng.uniform(3, 25)),
                          level=float(rng.uniform(-12, 0)),
                          thr=int(rng.integers(0, 0x4000))))
    return [lay_out(rng, build, specs)]


def random_windows(rng, build, count):
    specs = []
    for _ in range(count):
        kind = rng.choice(["burst", "burst", "burst", "noise", "zeros"])
        specs.append(spec(rng, build, kind=str(kind), w=int(rng.integers(1, build.w_max + 1)),
                          length=int(rng.integers(build.d, 3 * build.d)),
                          snr=float(rng.uniform(0, 25)), level=float(rng.uniform(-12, 3)),
                          thr=int(rng.integers(0, 0x10000)) if rng.random() < 0.3 else THR_RESET,
                          gap=int(rng.integers(SPAN_GAP, SPAN_GAP + 4))))
    return [lay_out(rng, build, specs)]


def resets(rng, build):
    segments = []
    # the second window is cut while its candidates are in the trees
    first = [spec(rng, build, w=4, gap=20), spec(rng, build, w=build.w_max)]
    seg = lay_out(rng, build, first)
    win = seg["windows"][1]
    segments.append(dict(seg, nb=(2 * (win["t0"] - win["w"])) // build.spb + 2))
    # the second window is cut after its last candidate, before its decision leaves
    second = [spec(rng, build, w=3, gap=20), spec(rng, build, w=6)]
    seg = lay_out(rng, build, second)
    win = seg["windows"][1]
    segments.append(dict(seg, nb=(2 * (win["t0"] + win["w"])) // build.spb + build.look + 5))
    # then the edge cases, from the reset state left by a cut window
    segments.extend(edges(rng, build))
    return segments


# file

def write(path, build, segments, base, rng):
    spb = build.spb
    idx_mod = 1 << build.beat_idx_w
    lines = [f"{build.lanes} {build.d} {len(segments)}"]
    seq = 0
    for number, seg in enumerate(segments):
        expect(build, seg)
        seg_base = base if number == 0 else int(rng.integers(0, 4))
        lines.append(f"{seg['nb']} {seg_base} {int(rng.integers(1, 5))} {len(seg['windows'])}")
        samples = seg["samples"]
        for beat in range(seg["nb"]):
            cols = slice(beat * spb, beat * spb + spb)
            x = np.stack([samples[0, cols], samples[1, cols]], axis=1).ravel()
            y = np.stack([samples[2, cols], samples[3, cols]], axis=1).ravel()
            lines.append(" ".join(str(int(v)) for v in np.concatenate([x, y])))
        for win in seg["windows"]:
            res = win["result"]
            t0 = (win["t0"] + build.lanes * seg_base) % (1 << 32)
            pat = 0
            for k, nib in enumerate(win["nibbles"]):
                pat |= int(nib) << (4 * k)
            lines.append(" ".join(str(v) for v in (
                win["fb"], seq % 256, int(rng.integers(0, 256)), t0, win["length"], win["w"],
                (win["fb"] + seg_base) % idx_mod, (win["lb"] + seg_base) % idx_mod, win["thr"],
                win["half"], win["out_level"], f"{pat:x}")))
            lines.append(" ".join(str(v) for v in (
                win["expected"], res["found"], (res["peak"] + spb * seg_base) % (1 << 33),
                res["fine"], res["metric"], res["energy"], win["deadline"])))
            seq += 1
    Path(path).write_text("\n".join(lines) + "\n")
    return segments


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("kind", choices=["edges", "levels", "b2b", "random", "reset"])
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--d", type=int, default=32)
    parser.add_argument("--w-max", type=int, default=32)
    parser.add_argument("--windows", type=int, default=12)
    parser.add_argument("--base", type=int, default=0,
                        help="beat index of the first beat, to cross the index wrap")
    parser.add_argument("--summary", action="store_true")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    build = Build(args.lanes, args.d)
    build.w_max = args.w_max
    if args.kind == "edges":
        segments = edges(rng, build)
    elif args.kind == "levels":
        segments = levels(rng, build)
    elif args.kind == "b2b":
        segments = back_to_back(rng, build, args.windows)
    elif args.kind == "random":
        segments = random_windows(rng, build, args.windows)
    else:
        segments = resets(rng, build)
    base = args.base % (1 << build.beat_idx_w)
    segments = write(args.out, build, segments, base, rng)
    if args.summary:
        for number, seg in enumerate(segments):
            for win in seg["windows"]:
                res = win["result"]
                print(number, win["kind"], "W", win["w"], "off", round(win["off"], 2),
                      "exp", win["expected"], "found", res["found"], "peak",
                      res["peak"] - 2 * win["t0"], "at", res["peak"] % build.spb,
                      "fine", res["fine"], "ties", res["count"],
                      "ratio", round(res["metric"] ** 0.5 / max(res["energy"], 1), 3))


if __name__ == "__main__":
    main()
