"""Bursts, lag sums and expected estimates for the bcr_solve testbench.

The arithmetic follows the interface specification (Angles, Unwrap and least
squares, Quality and reliability) with Python integers.  The testbench models
the source table and the timing itself.
"""

import argparse
import math
import re
import sys
from pathlib import Path

import numpy as np

# build parameters, read from bcr_pkg so that the model follows the build
PKG = Path(__file__).resolve().parents[3] / "rtl" / "bcr_pkg.sv"

CORDIC_W = 20
CORDIC_X_W = 22
CORDIC_ITERS = 16
ANG_W = 24
Z_W = 12
Z_MAX = 2047
N_MIN = 256
KQ = 26981
KQ_FRAC = 14
THR_DEFAULT = 0x0F5C

END_DONE, END_BUSY, END_SHORT, END_SHORT_STARTED, END_NONE = 0, 1, 2, 3, 4
REASON_NONE, REASON_QUALITY, REASON_SHORT, REASON_BUSY = 0, 1, 2, 3

TAG_END, TAG_BURST, TAG_PASS, TAG_APB, TAG_CLEAR = 0, 1, 2, 3, 4

QUEUE_SLACK = 40


def build_params(defines):
    text = PKG.read_text()
    values = {}
    for name in ("N_MAX", "M_MAX"):
        values[name] = int(re.search(r"localparam int %s = (\d+);" % name, text).group(1))
    for item in defines:
        key, value = item.split("=")
        values[key.replace("BCR_", "")] = int(value)
    # widths of C(0) and of the lag sums, as bcr_pkg derives them
    window_bits = (2 * values["N_MAX"] - 1).bit_length()
    values["C0_W"] = 2 * Z_W + window_bits
    values["ACC_W"] = 2 * Z_W + 1 + window_bits
    return values


# specification arithmetic

def atan_table():
    return [round(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << ANG_W)) for i in range(CORDIC_ITERS)]


ATAN = atan_table()


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def check_width(value, width):
    if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
        raise OverflowError("%d does not fit %d bits" % (value, width))


def cordic(x, y):
    check_width(x, CORDIC_X_W)
    check_width(y, CORDIC_X_W)
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 1 << (ANG_W - 1)
    for i in range(CORDIC_ITERS):
        if y < 0:
            x, y, angle = x - (y >> i), y + (x >> i), angle - ATAN[i]
        else:
            x, y, angle = x + (y >> i), y - (x >> i), angle + ATAN[i]
        check_width(x, CORDIC_X_W)
        check_width(y, CORDIC_X_W)
    return wrap(angle, ANG_W), x


def ls_coef(k):
    total = k * (k + 1) * (2 * k + 1) // 6
    return (2 ** 32 + total // 2) // total


def model(c0, lags, m_lags, thr):
    """One window; lags[m-1] = C(m) as (re, im).  Returns every intermediate value."""
    shift = max(0, c0.bit_length() - (CORDIC_W - 2))
    c0n = c0 >> shift
    phi = [0] * (m_lags + 1)
    mag = [0] * (m_lags + 1)
    for m in range(1, m_lags + 1):
        re_part, im_part = lags[m - 1]
        phi[m], mag[m] = cordic(re_part >> shift, im_part >> shift)

    pred = [0] * (m_lags + 1)
    unwrapped = [0] * (m_lags + 1)
    s_sum = [0] * (m_lags + 1)
    for m in range(1, m_lags + 1):
        p = (m + 1) // 2
        if m == 1:
            unwrapped[1] = phi[1]
        else:
            if p == 1:
                pred[m] = 2 * unwrapped[1]
            else:
                k = 2 * p - 2
                slope = (s_sum[k] * ls_coef(k) + (1 << 31)) >> 32
                pred[m] = m * slope
            unwrapped[m] = pred[m] + wrap(phi[m] - pred[m], ANG_W)
        s_sum[m] = s_sum[m - 1] + m * unwrapped[m]

    est = (s_sum[m_lags] * ls_coef(m_lags) + (1 << 25)) >> 26
    saturated = not -(1 << 31) <= est < (1 << 31)
    est = max(-(1 << 31), min((1 << 31) - 1, est))

    q_sum = sum(mag[1:])
    d = (m_lags * c0n * KQ) >> KQ_FRAC
    passed = d > 0 and q_sum * (1 << 16) > thr * d
    quality = 0 if d == 0 else min(65535, (q_sum << 16) // d)
    exact = d > 0 and (q_sum << 16) == quality * d
    return dict(est=est, quality=quality, passed=passed, exact=exact, saturated=saturated,
                shift=shift, phi=phi, pred=pred, unwrapped=unwrapped)


def solve(c0, lags, m_lags, thr):
    result = model(c0, lags, m_lags, thr)
    solve.last = result
    return result["est"], result["quality"], result["passed"]


# windows of fourth powers and their lag sums

def lag_sums(zx, zy, m_count):
    """C(0) and C(1) .. C(m_count) of the X and Y windows, exact integers."""
    c0 = int(np.sum(zx.real ** 2 + zx.imag ** 2) + np.sum(zy.real ** 2 + zy.imag ** 2))
    lags = []
    for m in range(1, m_count + 1):
        total_re = 0
        total_im = 0
        for z in (zx, zy):
            a = z[m:]
            b = z[:-m] if m < len(z) else z[:0]
            # a * conj(b)
            total_re += int(np.sum(a.real * b.real + a.imag * b.imag))
            total_im += int(np.sum(a.imag * b.real - a.real * b.imag))
        lags.append((total_re, total_im))
    return c0, lags


def quantize(values):
    re_part = np.clip(np.rint(values.real), -Z_MAX - 1, Z_MAX).astype(np.int64)
    im_part = np.clip(np.rint(values.imag), -Z_MAX - 1, Z_MAX).astype(np.int64)
    return re_part + 1j * im_part


class IntComplex:
    """Pair of int64 arrays with .real and .imag, exact where complex128 is not."""

    def __init__(self, re_part, im_part):
        self.real = re_part
        self.imag = im_part

    def __len__(self):
        return len(self.real)

    def __getitem__(self, index):
        return IntComplex(self.real[index], self.imag[index])


def tone_window(rng, n_eff, omega, amplitude, noise):
    windows = []
    for _ in range(2):
        k = np.arange(n_eff)
        phase = rng.uniform(0, 2 * math.pi)
        values = amplitude * np.exp(1j * (omega * k + phase))
        values = values + noise * (rng.standard_normal(n_eff) + 1j * rng.standard_normal(n_eff))
        q = quantize(values)
        windows.append(IntComplex(q.real.astype(np.int64), q.imag.astype(np.int64)))
    return windows


def noise_window(rng, n_eff, sigma):
    return tone_window(rng, n_eff, 0.0, 0.0, sigma)


# scenario

class Burst:
    def __init__(self, src, n_eff, m, thr, admitted, end):
        self.src = src
        self.n_eff = n_eff
        self.m = m
        self.thr = thr
        self.admitted = admitted
        self.end = end
        self.gap = 3
        self.desc_delay = 0
        self.spacing = 6
        self.apb_delay = -1
        self.apb_value = 0
        self.clear_delay = -1
        self.c0 = 0
        self.lags = []
        self.est = 0
        self.quality = 0
        self.passed = False
        self.ideal = None
        self.exact = False
        self.saturated = False
        self.near_edge = False
        self.wrapped = False
        self.phi1 = 0

    def short(self):
        return self.n_eff < N_MIN or self.n_eff <= 2 * self.m

    def estimated(self):
        return self.admitted and self.end == END_DONE and not self.short()

    def reason(self):
        if self.estimated() and self.passed:
            return REASON_NONE
        if self.short():
            return REASON_SHORT
        if not self.admitted or self.end == END_BUSY:
            return REASON_BUSY
        return REASON_QUALITY


def fill_lags(burst, c0, lags):
    """Lag sums of the passes; an odd M still sends C(M+1) in its last pass."""
    passes = (burst.m + 1) // 2
    burst.c0 = c0
    burst.lags = (list(lags) + [(0, 0)] * (2 * passes))[:2 * passes]
    burst.est, burst.quality, burst.passed = solve(c0, lags[:burst.m], burst.m, burst.thr)
    burst.exact = solve.last["exact"]
    burst.saturated = solve.last["saturated"]
    burst.phi1 = solve.last["phi"][1]
    burst.near_edge = any(abs(abs(wrap(solve.last["phi"][m] - solve.last["pred"][m], ANG_W))
                              - (1 << (ANG_W - 1))) <= m for m in range(2, burst.m + 1))


def tone_burst(rng, burst, omega, amplitude, noise):
    zx, zy = tone_window(rng, burst.n_eff, omega, amplitude, noise)
    c0, lags = lag_sums(zx, zy, burst.m + 1)
    fill_lags(burst, c0, lags)
    burst.ideal = omega / (2 * math.pi) * 2 ** 30
    burst.wrapped = abs(omega) > math.pi / 2 and (burst.phi1 < 0) != (omega < 0)


def noise_burst(rng, burst, sigma):
    zx, zy = noise_window(rng, burst.n_eff, sigma)
    c0, lags = lag_sums(zx, zy, burst.m + 1)
    fill_lags(burst, c0, lags)


def synthetic_burst(rng, burst, c0, reach):
    """Lag sums drawn at random with |Re|, |Im| up to reach * C(0)."""
    limit = int(reach * c0)
    lags = [(int(rng.integers(-limit, limit + 1)), int(rng.integers(-limit, limit + 1)))
            for _ in range(burst.m + 1)]
    fill_lags(burst, c0, lags)


def corner_burst(rng, burst, c0):
    """Lag sums on the corners (+-C(0), +-C(0)), so Q reaches D and the ratio clamps."""
    lags = [(int(rng.choice([-c0, c0])), int(rng.choice([-c0, c0]))) for _ in range(burst.m + 1)]
    fill_lags(burst, c0, lags)


def exact_burst(rng, burst):
    """C(0) with D a power of two, so Q 2^16 is a multiple of D and THR can equal the ratio."""
    choices = []
    for k in range(4, 17):
        c0 = -(-(1 << (k + KQ_FRAC)) // (burst.m * KQ))
        if (burst.m * c0 * KQ) >> KQ_FRAC == 1 << k:
            choices.append(c0)
    if not choices:
        zero_burst(burst)
        return
    c0 = int(rng.choice(choices))
    reach = max(1, c0 // 3)
    lags = [(int(rng.integers(-reach, reach + 1)), int(rng.integers(-reach, reach + 1)))
            for _ in range(burst.m + 1)]
    fill_lags(burst, c0, lags)
    burst.thr = burst.quality
    fill_lags(burst, c0, lags)


def walk_burst(rng, burst, push_up, c0_w, side=0):
    """Lag sums placed so that every lag unwraps close to half a turn from its prediction.

    With push_up each lag lands just short of +1/2 turn, so the slope climbs as far as the
    unwrap lets it; otherwise the side and the distance, 0 to m LSB, are drawn per lag.  With
    side every lag lands 4096 LSB inside half a turn on that side, which the CORDIC's error
    cannot cross, so the estimate comes within 0.05% of its bound.
    """
    shift = int(rng.integers(0, c0_w - (CORDIC_W - 2) + 1))
    c0 = (1 << (CORDIC_W - 2 + shift)) - 1 if shift else (1 << (CORDIC_W - 2)) - 1
    radius = (1 << 17) - 64
    lags = []
    for m in range(1, burst.m + 2):
        if m > burst.m:
            lags.append((0, 0))
            break
        if m == 1:
            pred = 0
        else:
            pred = model(c0, lags + [(1 << shift, 0)], m, 0)["pred"][m]
        if side:
            offset = side * ((1 << (ANG_W - 1)) - 4096)
        elif push_up:
            offset = (1 << (ANG_W - 1)) - int(rng.integers(1, 2 * m + 2))
        else:
            offset = int(rng.choice([-1, 1])) * ((1 << (ANG_W - 1)) - int(rng.integers(-m, m + 1)))
        target = wrap(pred + offset, ANG_W)
        theta = target / (1 << ANG_W) * 2 * math.pi
        x0 = int(round(radius * math.cos(theta)))
        y0 = int(round(radius * math.sin(theta)))
        best = None
        for dx in range(-6, 7):
            for dy in range(-6, 7):
                angle, _ = cordic(x0 + dx, y0 + dy)
                miss = abs(wrap(angle - target, ANG_W))
                if best is None or miss < best[0]:
                    best = (miss, x0 + dx, y0 + dy)
        _, x, y = best
        low = (1 << shift) - 1
        lags.append(((x << shift) + int(rng.integers(0, low + 1)),
                     (y << shift) + int(rng.integers(0, low + 1))))
    fill_lags(burst, c0, lags)


def zero_burst(burst):
    fill_lags(burst, 0, [(0, 0)] * (burst.m + 1))


def n_choice(rng, n_max):
    return int(rng.choice([n for n in (256, 320, 448, 512, 640, 1000, 1024) if n <= n_max]))


def m_choice(rng, m_max):
    choices = sorted({1, 2, 3, 4, 5, 7, min(8, m_max), m_max, max(1, m_max - 1)})
    return int(rng.choice([m for m in choices if m <= m_max]))


def short_n(rng):
    return int(rng.integers(1, N_MIN))


def make_scenario(case, rng, params, count):
    n_max = params["N_MAX"]
    m_max = params["M_MAX"]
    c0_w = params["C0_W"]
    srcs = list(rng.choice(256, size=6, replace=False))
    bursts = []
    apb_ops = []

    for _ in range(count):
        src = int(rng.choice(srcs))
        m = m_choice(rng, m_max)
        thr = THR_DEFAULT
        kind = rng.random()
        burst = None

        if case == "tones":
            burst = Burst(src, n_choice(rng, n_max), m, thr, True, END_DONE)
            edge = rng.random() < 0.25
            if edge:
                # both sides of baud/8, where the principal value of lag 1 flips
                omega = math.pi * (1 + rng.uniform(-0.01, 0.01)) * rng.choice([-1, 1])
            else:
                omega = rng.uniform(-0.97, 0.97) * math.pi
            amplitude = float(rng.choice([128.0, 128.0, 900.0, 1400.0, 6.0]))
            noise = float(rng.choice([0.0, 2.0, 20.0]))
            tone_burst(rng, burst, omega, amplitude, noise)
            burst.spacing = int(rng.choice([6, 6, 7, 8, 16]))
            burst.gap = int(rng.integers(3, 40))

        elif case == "noise":
            burst = Burst(src, n_choice(rng, n_max), m, thr, True, END_DONE)
            burst.thr = int(rng.choice([0, 1, THR_DEFAULT, THR_DEFAULT, 0x4000, 0xFFFF]))
            if kind < 0.35:
                noise_burst(rng, burst, float(rng.choice([128.0, 400.0, 2000.0])))
            elif kind < 0.5:
                zero_burst(burst)
            elif kind < 0.65:
                c0 = int(rng.integers(1, 1 << int(rng.integers(1, c0_w + 1))))
                synthetic_burst(rng, burst, c0, float(rng.choice([0.05, 0.5, 1.0])))
            elif kind < 0.8:
                # full C(0) as well, so that Q passes D by far and the ratio clamps
                bits = int(rng.choice([int(rng.integers(1, c0_w + 1)), c0_w]))
                corner_burst(rng, burst, int(rng.integers(1 << (bits - 1), 1 << bits)))
            elif kind < 0.85:
                exact_burst(rng, burst)
            else:
                tone_burst(rng, burst, rng.uniform(-0.9, 0.9) * math.pi, 128.0, 60.0)
            burst.spacing = int(rng.choice([6, 7, 9]))
            burst.gap = int(rng.integers(3, 30))

        elif case == "mixed":
            if kind < 0.15:
                burst = Burst(src, short_n(rng), m, thr, bool(rng.random() < 0.5), END_SHORT)
                if not burst.admitted:
                    burst.end = END_NONE
            elif kind < 0.25:
                burst = Burst(src, short_n(rng), m, thr, True, END_SHORT_STARTED)
            elif kind < 0.35:
                burst = Burst(src, n_choice(rng, n_max), m, thr, False, END_NONE)
            elif kind < 0.45:
                burst = Burst(src, n_choice(rng, n_max), m, thr, True, END_BUSY)
            elif kind < 0.5:
                burst = Burst(src, short_n(rng), m, thr, True, END_BUSY)
            else:
                burst = Burst(src, n_choice(rng, n_max), m, thr, True, END_DONE)
                if rng.random() < 0.6:
                    tone_burst(rng, burst, rng.uniform(-0.95, 0.95) * math.pi, 128.0, 10.0)
                else:
                    noise_burst(rng, burst, 128.0)
            burst.gap = int(rng.integers(3, 25))
            burst.desc_delay = int(rng.choice([0, 0, 2, 8, 40]))
            burst.spacing = int(rng.choice([6, 8, 16]))

        elif case == "b2b":
            # the sustained rate: one job of ceil(M/2) passes of six cycles per burst
            m = int(rng.choice([1, 2, 2, 3, 4, min(6, m_max)]))
            burst = Burst(src, 256, m, thr, True, END_DONE)
            tone_burst(rng, burst, rng.uniform(-0.9, 0.9) * math.pi, 128.0, 5.0)
            burst.gap = 6 * ((m + 1) // 2)
            burst.spacing = 6

        elif case == "edges":
            m = int(rng.choice([m for m in (2, 3, 4, 5, m_max - 1, m_max) if 2 <= m <= m_max]))
            burst = Burst(src, n_choice(rng, n_max), m, int(rng.choice([0, THR_DEFAULT])), True,
                          END_DONE)
            walk_burst(rng, burst, rng.random() < 0.3, c0_w)
            burst.gap = int(rng.integers(3, 30))
            burst.spacing = int(rng.choice([6, 7, 12]))

        elif case == "reach":
            # the largest estimate the unwrap allows, on both sides
            m = int(rng.choice(sorted({2, min(4, m_max), m_max - 1, m_max} - {0, 1})))
            burst = Burst(src, n_choice(rng, n_max), m, THR_DEFAULT, True, END_DONE)
            walk_burst(rng, burst, False, c0_w, side=int(rng.choice([-1, 1])))
            burst.gap = int(rng.integers(3, 30))
            burst.spacing = int(rng.choice([6, 7, 12]))

        elif case == "table":
            if kind < 0.2:
                burst = Burst(src, short_n(rng), m, thr, True, END_SHORT)
            elif kind < 0.3:
                burst = Burst(src, n_choice(rng, n_max), m, thr, False, END_NONE)
            else:
                burst = Burst(src, n_choice(rng, n_max), m, thr, True, END_DONE)
                tone_burst(rng, burst, rng.uniform(-0.9, 0.9) * math.pi, 128.0, 10.0)
                if burst.passed and rng.random() < 0.6:
                    burst.apb_delay = int(rng.integers(9, 18))
                    burst.apb_value = int(rng.integers(0, 1 << 32))
                elif burst.passed and rng.random() < 0.3:
                    burst.clear_delay = int(rng.integers(11, 16))
            burst.gap = int(rng.integers(3, 20))
            burst.spacing = int(rng.choice([6, 7, 10]))

        else:
            raise SystemExit("unknown case " + case)

        # thresholds on the quality itself, to hit the equality of the compare
        if burst.estimated() and case in ("noise", "tones") and rng.random() < 0.15:
            burst.thr = int(min(65535, burst.quality + int(rng.choice([-1, 0, 0, 1]))))
            burst.thr = max(0, burst.thr)
            burst.est, burst.quality, burst.passed = solve(
                burst.c0, burst.lags[:burst.m], burst.m, burst.thr)

        if burst.end in (END_DONE,) and not burst.lags:
            zero_burst(burst)
        bursts.append(burst)

    # The correlator runs one job at a time and drops late ones, which the scenario does not
    # model, so bursts are spaced to leave at most QUEUE_SLACK cycles of jobs waiting.
    start = 0
    busy_until = 0
    for b in bursts:
        start += b.gap
        if start < busy_until - QUEUE_SLACK:
            b.gap += busy_until - QUEUE_SLACK - start
            start = busy_until - QUEUE_SLACK
        if b.end == END_DONE:
            busy_until = max(start, busy_until) + ((b.m + 1) // 2) * b.spacing + 4

    # APB traffic and clears, in cycles from the first burst
    span = sum(b.gap + 8 * ((b.m + 1) // 2) for b in bursts) + 200
    if case in ("table", "mixed", "tones"):
        for _ in range(count // (1 if case == "table" else 3)):
            cycle = int(rng.integers(0, span))
            we = bool(rng.random() < 0.5)
            idx = int(rng.choice(srcs)) if rng.random() < 0.8 else int(rng.integers(0, 256))
            apb_ops.append((TAG_APB, cycle, int(we), idx, int(rng.integers(0, 1 << 32))))
    if case in ("table", "mixed"):
        for _ in range(max(1, count // 40)):
            apb_ops.append((TAG_CLEAR, int(rng.integers(0, span))))
    apb_ops.sort(key=lambda op: op[1])
    return bursts, apb_ops


def hex64(value):
    return "%x" % (value & ((1 << 64) - 1))


def check_widths(bursts, params):
    for b in bursts:
        if not 0 <= b.c0 < 1 << params["C0_W"]:
            raise SystemExit("C(0) of %d does not fit %d bits" % (b.c0, params["C0_W"]))
        for re_part, im_part in b.lags:
            for value in (re_part, im_part):
                check_width(value, params["ACC_W"])


def write(path, bursts, apb_ops, params):
    lines = ["%d %d %d" % (params["M_MAX"], params["N_MAX"], len(bursts))]
    for b in bursts:
        lines.append(" ".join(str(v) for v in (
            TAG_BURST, b.src, b.n_eff, b.m, b.thr, int(b.admitted), b.end, b.gap, b.desc_delay,
            b.spacing, b.apb_delay)) + " " + hex64(b.apb_value) + " " + " ".join(str(v) for v in (
                b.clear_delay,
                int(b.estimated()), int(b.estimated() and b.passed), b.reason())) + " " +
            hex64(b.est if b.estimated() else 0) + " " +
            str(b.quality if b.estimated() else 0) + " " + hex64(b.c0) + " " +
            str(len(b.lags) // 2 if b.end == END_DONE else 0))
        if b.end == END_DONE:
            for p in range(len(b.lags) // 2):
                a = b.lags[2 * p]
                c = b.lags[2 * p + 1]
                lines.append(" ".join([str(TAG_PASS), hex64(a[0]), hex64(a[1]), hex64(c[0]),
                                       hex64(c[1])]))
    for op in apb_ops:
        if op[0] == TAG_APB:
            lines.append("%d %d %d %d %s" % (op[0], op[1], op[2], op[3], hex64(op[4])))
        else:
            lines.append("%d %d" % (op[0], op[1]))
    lines.append(str(TAG_END))
    Path(path).write_text("\n".join(lines) + "\n")


def self_check(bursts):
    """Coherent tones inside the capture range must land near their frequency."""
    worst = 0.0
    for b in bursts:
        if b.ideal is not None and b.estimated() and b.quality >= 1 << 15:
            error = abs(b.est - b.ideal) / 2 ** 30 * 2 * math.pi
            edge = abs(b.ideal) > 0.9 * 2 ** 29
            if not edge:
                worst = max(worst, error)
    if worst > 0.05:
        raise SystemExit("model check: estimate off by %.4f rad per symbol" % worst)
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=120)
    parser.add_argument("--define", action="append", default=[])
    args = parser.parse_args()

    params = build_params(args.define)
    rng = np.random.default_rng(args.seed)
    bursts, apb_ops = make_scenario(args.case, rng, params, args.bursts)
    worst = self_check(bursts)
    check_widths(bursts, params)
    write(args.out, bursts, apb_ops, params)
    est = [b for b in bursts if b.estimated()]
    print("%s: %d bursts, %d estimated, %d reliable, worst tone error %.5f rad" %
          (args.case, len(bursts), len(est), sum(b.passed for b in est), worst))
    print("%s: %d with C(0) = 0, %d clamped, %d with THR at the ratio, %d exact, %d lag-1 wraps, "
          "%d unwraps within m of half a turn, %d saturated, largest |est| %d, M %s" % (
              args.case, sum(b.c0 == 0 for b in est), sum(b.quality == 65535 for b in est),
              sum(b.thr == b.quality for b in est), sum(b.exact for b in est),
              sum(b.wrapped for b in est), sum(b.near_edge for b in est),
              sum(b.saturated for b in est), max([abs(b.est) for b in est], default=0),
              sorted({b.m for b in bursts})))


if __name__ == "__main__":
    sys.exit(main())
