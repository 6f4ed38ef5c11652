#!/usr/bin/env python3
import argparse
import math
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import floatmodel  # noqa: E402
import refmodel  # noqa: E402
from channel import Channel  # noqa: E402
from params import Params, ls_coef  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {text}")


def package_tables():
    text = open(os.path.join(ROOT, "rtl", "bcr_pkg.sv")).read()
    tables = {}
    body = re.search(r"ATAN_TABLE\[\w+\]\s*=\s*'\{(.*?)\};", text, re.S).group(1)
    tables["ATAN_TABLE"] = [int(v) for v in re.findall(r"\d+'d(\d+)", body)]
    values = {}
    for name in ("SQ_SHIFT", "SQ_W", "Z_SHIFT", "Z_W", "ANG_W", "CORDIC_W", "CORDIC_ITERS",
                 "KQ", "THR_RESET", "PA_W", "CPE_ITERS", "LUT_AMP", "ROT_SHIFT"):
        match = re.search(r"localparam int " + name + r"\s*=\s*'?h?([0-9a-fA-F]+);", text)
        raw = match.group(1)
        values[name] = int(raw, 16) if "'h" in match.group(0) else int(raw)
    return tables, values


def check_package(p, checks):
    tables, values = package_tables()
    checks.check(tables["ATAN_TABLE"][:p.cordic_iters] == p.atan_table[:p.cordic_iters],
                 "ATAN_TABLE differs from round(atan(2^-i) / 2pi * 2^24)")
    # the carrier phase takes ATAN_TABLE rounded to its own angle width
    shift = p.ang_w - p.pa_w
    cpe_table = [(v + (1 << shift >> 1)) >> shift for v in tables["ATAN_TABLE"][:p.cpe_iters]]
    checks.check(cpe_table == p.cpe_atan_table,
                 "ATAN_TABLE rounded to 2^-12 turn differs from round(atan(2^-i) / 2pi * 2^12)")
    mine = {"SQ_SHIFT": p.sq_shift, "SQ_W": p.sq_w, "Z_SHIFT": p.z_shift, "Z_W": p.z_w,
            "ANG_W": p.ang_w, "CORDIC_W": p.cordic_w, "CORDIC_ITERS": p.cordic_iters, "KQ": p.kq,
            "THR_RESET": p.thr_reset, "PA_W": p.pa_w, "CPE_ITERS": p.cpe_iters, "LUT_AMP": p.lut_amp,
            "ROT_SHIFT": p.rot_shift}
    for name, value in mine.items():
        checks.check(values[name] == value, f"{name} is {values[name]} in the package, {value} in the model")
    gain = np.prod([math.sqrt(1 + 4.0 ** -i) for i in range(p.cordic_iters)])
    checks.check(round(gain * 2 ** p.kq_frac) == p.kq, "KQ is not the CORDIC gain")


def cordic_bound(table, iters, ang_w, radius):
    scale = 2 ** ang_w / (2 * np.pi)
    rounding = sum(abs(table[i] - math.atan(2.0 ** -i) * scale) for i in range(iters))
    return rounding + math.atan(2.0 ** -(iters - 1)) * scale + iters * scale / radius


def check_cordic(p, checks, rng):
    # truncating shifts lose about one LSB of x or y per iteration, so the bound
    # grows as the radius shrinks
    angles = rng.uniform(-0.5, 0.5, 20000)
    for low, high in ((2 ** 12, 2 ** 14), (2 ** 14, 2 ** 16), (2 ** 16, 2 ** 18)):
        radius = rng.uniform(low, high, angles.size)
        x = np.round(radius * np.cos(2 * np.pi * angles)).astype(np.int64)
        y = np.round(radius * np.sin(2 * np.pi * angles)).astype(np.int64)
        angle, mag = refmodel.cordic(x, y, p.atan_table, p.cordic_iters, p.ang_w)
        ref = np.arctan2(y, x) / (2 * np.pi) * 2 ** p.ang_w
        error = np.max(np.abs(signed_diff(angle, ref, p.ang_w)))
        bound = cordic_bound(p.atan_table, p.cordic_iters, p.ang_w, low)
        checks.check(error <= bound, f"lag CORDIC angle error {error:.1f} > {bound:.1f} at radius {low}")
        gain = p.kq / 2 ** p.kq_frac
        mag_error = np.max(np.abs(mag / gain - np.hypot(x, y)) / np.hypot(x, y))
        checks.check(mag_error < p.cordic_iters / low + 1e-4, f"lag CORDIC magnitude error {mag_error:.2e}")
        print(f"lag CORDIC, radius 2^{low.bit_length() - 1} to 2^{high.bit_length() - 1}: max angle error "
              f"{error:.1f} (bound {bound:.1f}) of 2^-24 turn, magnitude {mag_error:.1e}")

    for low, high in ((2 ** 10, 2 ** 12), (2 ** 12, 2 ** 16)):
        radius = rng.uniform(low, high, angles.size)
        x = np.round(radius * np.cos(2 * np.pi * angles)).astype(np.int64)
        y = np.round(radius * np.sin(2 * np.pi * angles)).astype(np.int64)
        angle, _ = refmodel.cordic(x, y, p.cpe_atan_table, p.cpe_iters, p.pa_w)
        ref = np.arctan2(y, x) / (2 * np.pi) * 2 ** p.pa_w
        error = np.max(np.abs(signed_diff(angle, ref, p.pa_w)))
        bound = cordic_bound(p.cpe_atan_table, p.cpe_iters, p.pa_w, low)
        checks.check(error <= bound, f"CPE CORDIC angle error {error:.2f} > {bound:.2f} at radius {low}")
        print(f"CPE CORDIC, radius 2^{low.bit_length() - 1} to 2^{high.bit_length() - 1}: max angle error "
              f"{error:.2f} (bound {bound:.2f}) of 2^-12 turn")

    # the axes and the negative x half-plane
    for xv, yv, want in ((1 << 17, 0, 0), (0, 1 << 17, 1 << 22), (-(1 << 17), 0, -(1 << 23)),
                         (0, -(1 << 17), -(1 << 22))):
        angle, _ = refmodel.cordic(np.array([xv]), np.array([yv]), p.atan_table, p.cordic_iters, p.ang_w)
        checks.check(abs(signed_diff(angle, np.array([want]), p.ang_w)[0]) <= 2 * p.atan_table[15],
                     f"CORDIC of ({xv}, {yv}) gave {angle[0]}")


def signed_diff(a, b, width):
    turn = 2.0 ** width
    d = (np.asarray(a, dtype=float) - b) / turn
    return (d - np.round(d)) * turn


def check_solve(p, checks, rng):
    # clean lag angles of a line through the origin, wrapped; the reference is the
    # least-squares slope through the origin of the unwrapped angles, and numpy's
    # polyfit on the same points checks that the unwrap found the line
    for m_count in (1, 2, 3, 4, 7, 16, 64):
        worst = 0.0
        for _ in range(200):
            slope = rng.uniform(-0.49, 0.49) / max(1, m_count // 2)
            turns = slope * np.arange(m_count + 1)
            phi = [int(v) for v in signed_wrap(np.round(turns * 2 ** p.ang_w), p.ang_w)]
            est, big_phi = refmodel.solve(p, phi, m_count)
            lags = np.arange(1, m_count + 1, dtype=float)
            values = np.array(big_phi[1:], dtype=float)
            through_origin = np.linalg.lstsq(lags[:, None], values, rcond=None)[0][0]
            want = through_origin / 2 ** p.ang_w / 4 * 2 ** 32
            bound = 1.0 + abs(want) * 0.5 / ls_coef(m_count)
            worst = max(worst, abs(est - want) / bound)
            if m_count > 1:
                fit = np.polyfit(lags, values / 2 ** p.ang_w, 1)
                unwrapped = abs(fit[0] - slope) < 1e-6 and abs(fit[1]) < 1e-6
            else:
                unwrapped = abs(values[0] / 2 ** p.ang_w - slope) < 1e-6
            if worst > 1 or not unwrapped:
                break
        checks.check(worst <= 1, f"solve M={m_count}: est off the least squares by {worst:.2f} of its bound")
        checks.check(unwrapped, f"unwrap M={m_count}: polyfit does not find the line")
    coef = [ls_coef(k) for k in range(1, 65)]
    want = [round(2 ** 32 / (k * (k + 1) * (2 * k + 1) / 6)) for k in range(1, 65)]
    checks.check(coef == want, "ls_coef differs from round(2^32 / sum j^2)")


def signed_wrap(values, width):
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    return np.where(values >> (width - 1), values - (1 << width), values)


def check_clean_tones(p, checks, rng):
    channel = Channel(11, "selfcheck clean", linewidth=0.0)
    windows, fx, fy, freqs = [], [], [], []
    for _ in range(100):
        freq = rng.uniform(-3.5e9, 3.5e9)
        (xi, xq), (yi, yq) = channel.burst_int(512, None, freq)
        windows.append((xi, xq, yi, yq))
        fx.append(xi + 1j * xq)
        fy.append(yi + 1j * yq)
        freqs.append(freq)
    results = refmodel.estimate_windows(p, windows, [16] * 100, [p.thr_reset] * 100)
    est = np.array([r["est"] for r in results], dtype=float) / 2 ** 32 * p.baud
    flt, _ = floatmodel.estimate(np.array(fx), np.array(fy), 16)
    flt *= p.baud
    worst = np.max(np.abs(est - flt))
    worst_true = np.max(np.abs(est - np.array(freqs)))
    checks.check(worst < 20e3, f"clean tones: bit-accurate and float differ by {worst / 1e3:.1f} kHz")
    checks.check(worst_true < 200e3, f"clean tones: estimate off by {worst_true / 1e3:.1f} kHz")
    checks.check(all(r["reliable"] for r in results), "clean tones: quality failed")
    print(f"clean tones (+-3.5 GHz, no noise): bit-accurate vs float {worst / 1e3:.2f} kHz, "
          f"vs true offset {worst_true / 1e3:.2f} kHz")


def check_nco(p, checks):
    size = 1 << p.lut_idx_w
    cos = np.array(p.cos_table)
    sin = np.array(p.sin_table)
    checks.check(cos[0] == p.lut_amp and sin[size // 4] == p.lut_amp and cos[size // 2] == -p.lut_amp,
                 "NCO table end points")
    k = np.arange(size)
    checks.check(np.all(np.abs(cos - p.lut_amp * np.cos(2 * np.pi * k / size)) <= 0.5)
                 and np.all(np.abs(sin - p.lut_amp * np.sin(2 * np.pi * k / size)) <= 0.5), "NCO table rounding")
    checks.check(np.all(cos == np.roll(sin, -size // 4)), "NCO cosine is not the shifted sine")
    # derotating a rotated constellation point lands on the grid
    theta = np.arange(0, 1 << 32, 1 << 22, dtype=np.int64)
    index = ((theta + (1 << 21)) >> 22) & (size - 1)
    ang = 2 * np.pi * index / size
    a = np.round(128 * np.cos(ang) - 128 * np.sin(ang)).astype(np.int64)
    b = np.round(128 * np.sin(ang) + 128 * np.cos(ang)).astype(np.int64)
    i, q = refmodel.derotate(p, a, b, index)
    checks.check(np.max(np.abs(i - 128)) <= 1 and np.max(np.abs(q - 128)) <= 1, "NCO derotation of a rotated point")
    index = refmodel.nco_index(p, 4, -1)
    checks.check(list(index) == [0, 0, 0, 0], "NCO index near zero phase")
    index = refmodel.nco_index(p, 3, 1 << 30)
    checks.check(list(index) == [0, 256, 512], "NCO quarter-turn steps")
    # saturation of the derotator at full scale
    i, q = refmodel.derotate(p, np.array([-512]), np.array([-512]), np.array([128]))
    checks.check(i[0] == -512 and q[0] in (0, -1, 1), f"derotator at full scale gave {i[0]}, {q[0]}")


def check_pow4(p, checks):
    values = np.arange(-512, 512)
    i, q = np.meshgrid(values, values)
    i, q = i.ravel(), q.ravel()
    zr, zi = refmodel.pow4(p, i, q)
    limit = (1 << (p.z_w - 1)) - 1
    checks.check(zr.max() <= limit and zr.min() >= -limit - 1 and zi.max() <= limit and zi.min() >= -limit - 1,
                 "fourth power out of range")
    # with exact arithmetic, a saturated output has the sign of the unsaturated value
    exact = (i + 1j * q).astype(complex) ** 4 / 2.0 ** (2 * p.sq_shift + p.z_shift)
    big = np.abs(exact) > 4 * limit
    checks.check(np.all(np.sign(zr[big & (np.abs(exact.real) > 2 * limit)]) ==
                        np.sign(exact.real[big & (np.abs(exact.real) > 2 * limit)])),
                 "fourth power wrapped (real)")
    checks.check(np.all(np.sign(zi[big & (np.abs(exact.imag) > 2 * limit)]) ==
                        np.sign(exact.imag[big & (np.abs(exact.imag) > 2 * limit)])),
                 "fourth power wrapped (imag)")
    corner = refmodel.pow4(p, np.array([-512, 511, -512]), np.array([-512, 511, 511]))
    checks.check(list(corner[0]) == [-2048, -2048, -2048] and list(corner[1]) == [0, 0, -128],
                 f"fourth power of full-scale corners {corner}")
    # one point against Python integers
    a, b = 300, -411
    ur = max(-2048, min(2047, (a * a - b * b + 128) >> 8))
    ui = max(-2048, min(2047, (2 * a * b + 128) >> 8))
    want = (max(-2048, min(2047, (ur * ur - ui * ui + 64) >> 7)), max(-2048, min(2047, (2 * ur * ui + 64) >> 7)))
    got = refmodel.pow4(p, np.array([a]), np.array([b]))
    checks.check((got[0][0], got[1][0]) == want, f"fourth power of {a}{b:+}j: {got} for {want}")
    nominal = refmodel.pow4(p, np.array([128]), np.array([128]))
    checks.check(nominal[0][0] == -128 and nominal[1][0] == 0, f"nominal fourth power {nominal}")
    print(f"fourth power: corners {[int(v) for v in corner[0]]}, nominal (128+128j)^4 -> {int(nominal[0][0])}")


def check_threshold_and_scaling(p, checks, count):
    channel = Channel(7, "selfcheck threshold")
    rng = np.random.default_rng(7)
    lines = []

    def run(windows, n):
        return refmodel.estimate_windows(p, windows, [16] * len(windows), [p.thr_reset] * len(windows))

    good_windows, fx, fy, freqs = [], [], [], []
    for _ in range(count):
        freq = rng.uniform(-3e9, 3e9)
        (xi, xq), (yi, yq) = channel.burst_int(512, 6.0, freq)
        good_windows.append((xi, xq, yi, yq))
        fx.append(xi + 1j * xq)
        fy.append(yi + 1j * yq)
        freqs.append(freq)
    good = run(good_windows, 512)
    pass_rate = np.mean([r["reliable"] for r in good])
    q_good = np.array([r["quality"] for r in good]) / 65536
    lines.append(f"6 dB, N=512, M=16: {int(pass_rate * count)}/{count} pass, quality min "
                 f"{q_good.min():.4f}, 1st percentile {np.percentile(q_good, 1):.4f}, median {np.median(q_good):.4f}")
    checks.check(pass_rate >= 0.98, f"threshold rejects {100 * (1 - pass_rate):.1f}% of 6 dB bursts")

    for n in (256, 512):
        noise_windows = [tuple(v for pol in channel.noise_int(n) for v in pol) for _ in range(count)]
        noise = run(noise_windows, n)
        fail_rate = 1 - np.mean([r["reliable"] for r in noise])
        q_noise = np.array([r["quality"] for r in noise]) / 65536
        lines.append(f"noise 128 per component, N={n}, M=16: {int(round(fail_rate * count))}/{count} fail, "
                     f"quality max {q_noise.max():.4f}, 98th percentile {np.percentile(q_noise, 98):.4f}")
        checks.check(fail_rate >= 0.98, f"threshold passes {100 * (1 - fail_rate):.1f}% of noise at N={n}")

    est = np.array([r["est"] for r in good], dtype=float) / 2 ** 32 * p.baud - freqs
    flt, _ = floatmodel.estimate(np.array(fx), np.array(fy), 16)
    flt = flt * p.baud - freqs
    ratio = est.std() / flt.std()
    lines.append(f"6 dB, N=512, M=16 error std: bit-accurate {est.std() / 1e6:.3f} MHz, float "
                 f"{flt.std() / 1e6:.3f} MHz, ratio {ratio:.3f}")
    checks.check(abs(ratio - 1) <= 0.1, f"fourth-power scaling: std ratio {ratio:.3f} at 6 dB")
    return lines


def check_block(p, checks):
    from scenario import Scenario, noise_burst, signal_burst
    channel = Channel(13, "selfcheck block")
    lanes = p.lanes

    # framing: counts worked out by hand from the framing rules
    sc = Scenario(p, 1, "selfcheck framing")
    sc.reset(4)
    sc.beat(sc.random_beat())                      # no open burst: 1
    sc.idle(3)
    sc.burst(signal_burst(channel, 2 * lanes)[0], src=1, tlast=False)
    sc.burst(signal_burst(channel, 3 * lanes)[0], src=2)   # 2 cycles after: discarded, 1
    sc.idle(3)
    sc.burst(signal_burst(channel, 3 * lanes)[0], src=3, tlast=False)
    sc.idle(1)                                     # truncates the burst of src 3
    sc.beat(sc.random_beat())                      # no open burst: 1
    sc.beat(sc.random_beat(), last=1)              # no open burst: 1
    sc.idle(3)
    sc.burst(signal_burst(channel, 4 * lanes)[0], src=4, tlast=False)
    sc.burst(signal_burst(channel, lanes // 2)[0], src=5)   # 4 cycles after: truncates src 4
    sc.idle(300)
    sc.end_checks()
    model = refmodel.Model(p, sc).run()
    got = {op.addr: op.expected for op in sc.apb}
    want = {0x06C: 4, 0x070: 3, 0x040: 4}
    for addr, value in want.items():
        checks.check(got[addr] == value, f"framing: counter 0x{addr:03x} is {got[addr]}, {value} by hand")
    checks.check([b.src for b in model.bursts] == [1, 3, 4, 5], "framing: accepted sources")
    checks.check([len(b.beat_refs) for b in model.bursts] == [2, 3, 4, 1], "framing: burst lengths")

    # admission and deadline at N=512 and N=1024 with M=16 (production timing)
    if (p.lanes, p.n_max, p.m_max) == (64, 1024, 16):
        sc = Scenario(p, 2, "selfcheck schedule")
        sc.reset(4)
        sc.until(100)
        starts = [100, 120, 140, 190]
        for start in starts:
            sc.until(start)
            sc.burst(signal_burst(channel, 512)[0], src=7)
        sc.until(500)
        sc.write(sc.now, "EST_CFG", 1024 | (16 << 16))
        sc.until(600)
        sc.burst(signal_burst(channel, 1024)[0], src=8)
        sc.until(630)
        sc.burst(signal_burst(channel, 1024)[0], src=8)
        sc.until(660)
        sc.burst(signal_burst(channel, 255)[0], src=8)
        sc.until(1200)
        model = refmodel.Model(p, sc).run()
        kinds = ["est" if b.estimated else ("short" if b.short else "busy") for b in model.bursts]
        # 120 waits in the second slot, 140 finds no slot, 190 gets the slot that is free from
        # 165 and starts at 228, before its deadline. The queued N=1024 job could start at 648
        # at the earliest, past its latest start of 639, so it is dropped and its slot is free
        # for the short burst at 660.
        want = ["est", "est", "busy", "est", "est", "busy", "short"]
        checks.check(kinds == want, f"schedule: {kinds}, {want} by hand")
        checks.check([b.admitted for b in model.bursts] == [True, True, False, True, True, True, True],
                     "schedule: admission")

    # solver contexts at N=1024 and M=16, where a waiting job always misses its deadline
    if (p.lanes, p.n_max, p.m_max) == (64, 1024, 16):
        sc = Scenario(p, 4, "selfcheck contexts")
        sc.reset(4)
        sc.write(sc.now, "EST_CFG", 1024 | (16 << 16))
        groups = [
            # one beat starts no job, so the burst 3 cycles later finds a context
            ([(0, 16), (128, 1), (131, 16)], ["est", "short", "est"]),
            # the first job frees its context 6 cycles after its last pass, in cycle 133
            ([(0, 16), (128, 2), (132, 16)], ["est", "short", "busy"]),
            ([(0, 16), (128, 2), (133, 16)], ["est", "short", "est"]),
            # the correlator is idle in the cycle after a stopped job's last beat
            ([(0, 16), (140, 2), (143, 16)], ["est", "short", "est"]),
            # the ends of five one-beat windows are taken after the first job's, in cycles 133
            # to 137, so the stopped jobs free their contexts in cycles 140 and 141
            ([(0, 16)] + [(20 + 4 * k, 1) for k in range(5)] + [(129, 2), (133, 2), (139, 16)],
             ["est"] + ["short"] * 7 + ["busy"]),
            ([(0, 16)] + [(20 + 4 * k, 1) for k in range(5)] + [(129, 2), (133, 2), (140, 16)],
             ["est"] + ["short"] * 7 + ["est"]),
        ]
        want = []
        for bursts, kinds in groups:
            sc.idle(400)
            base = sc.now
            for offset, beats in bursts:
                sc.until(base + offset)
                sc.burst(signal_burst(channel, beats * lanes)[0], src=9)
            want += kinds
        sc.idle(400)
        model = refmodel.Model(p, sc).run()
        kinds = ["est" if b.estimated else ("short" if b.short else "busy") for b in model.bursts]
        checks.check(kinds == want, f"contexts: {kinds}, {want} by hand")

    # result pushes behind a job whose estimate is held from cycle 200, worked out by hand
    # from the descriptor, table read and push rules
    order = refmodel.ResultOrder(refmodel.NOMINAL_TIMING)
    pushes = [order.push(10, end=150, ready=200)] + [order.push(13 + 3 * k) for k in range(6)]
    checks.check(pushes == [200, 201, 203, 204, 206, 207, 209],
                 f"result order: refused bursts pushed in {pushes}, two in every three cycles by hand")
    order = refmodel.ResultOrder(refmodel.NOMINAL_TIMING)
    pushes = [order.push(10, end=90, ready=100, stores=True)]
    pushes += [order.push(20 + 10 * k, end=40, ready=60, stores=True) for k in range(4)]
    checks.check(pushes == [100, 101, 103, 105, 107],
                 f"result order: stored estimates pushed in {pushes}, one in every two cycles by hand")
    order = refmodel.ResultOrder(refmodel.NOMINAL_TIMING)
    pushes = [order.push(10, end=20), order.push(30, end=40), order.push(50, end=49)]
    checks.check(pushes == [22, 42, 51], f"result order: ends held 2 cycles after they are taken, {pushes}")

    # a waiting job dropped in the cycle before its latest start, its slot free 4 cycles later
    if (p.lanes, p.n_max, p.m_max) == (64, 1024, 16):
        sc = Scenario(p, 5, "selfcheck drop")
        sc.reset(4)
        admitted = []
        for probe in (111, 112):
            sc.write(sc.now, "EST_CFG", 1024 | (16 << 16))
            sc.idle(20)
            base = sc.now
            sc.burst(signal_burst(channel, 1024)[0], src=10)
            sc.write(base + 7, "EST_CFG", 256 | (16 << 16))
            # latest start 20 + 160 - 48 - 23 = 109, so the drop is in cycle 108
            sc.until(base + 20)
            sc.burst(signal_burst(channel, 256)[0], src=11)
            sc.until(base + probe)
            sc.burst(signal_burst(channel, 256)[0], src=12)
            sc.idle(400)
            admitted.append(base + probe)
        model = refmodel.Model(p, sc).run()
        seen = {b.t0: b.admitted for b in model.bursts}
        checks.check([seen[t] for t in admitted] == [False, True],
                     f"drop: bursts 111 and 112 cycles after the long job admitted {[seen[t] for t in admitted]}")

    # address bits 1:0 are ignored
    regs = refmodel.Registers(p)
    checks.check(regs.read(0x001) == (p.id_value, 0) and regs.read(0x003) == (p.id_value, 0),
                 "registers: ID at 0x001 and 0x003")
    checks.check(regs.write(0x403, 0x1234) == 0 and regs.read(0x400) == (0x1234, 0) and regs.valid[0],
                 "registers: SRC_TABLE0 written at 0x403")
    checks.check(regs.write(0x00B, 0x1000, strb=0x3) == 1 and regs.read(0x00E) == (p.thr_reset, 0)
                 and regs.read(0x032) == (0, 1),
                 "registers: PSLVERR on a partial strobe and an unmapped address")

    # fallback applies the source's stored estimate, and masked lanes leave as zero
    sc = Scenario(p, 3, "selfcheck fallback")
    sc.reset(4)
    sc.idle(10)
    job = p.job_cycles(p.n_reset, p.m_reset)
    first = sc.burst(signal_burst(channel, p.n_reset, 14.0)[0], src=3)
    sc.until(first + job + 20)
    sc.burst(noise_burst(channel, p.n_reset + 5), src=3)
    sc.until(sc.now + job + 20)
    sc.burst(noise_burst(channel, p.n_reset), src=4)
    sc.until(sc.now + 400)
    model = refmodel.Model(p, sc).run()
    good, noise, fresh = model.bursts
    checks.check(good.reliable and not good.fallback, "fallback: reliable burst")
    checks.check(noise.fallback and noise.reason == refmodel.REASON_QUALITY and noise.step == good.est
                 and not noise.no_stored, "fallback: stored estimate applied")
    checks.check(fresh.fallback and fresh.no_stored and fresh.step == 0, "fallback: nothing stored")
    beats = model.burst_beats(noise)
    last = beats[-1][2]
    checks.check(np.all(last[:, 5:] == 0) and np.any(last[:, :5] != 0), "masked lanes are zero")
    fields = p.unpack_tuser_out(beats[-1][1])
    checks.check(fields["lanes"] == 5 and fields["reason"] == 1 and fields["first"] == 0,
                 f"record of the noise burst {fields}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=1000)
    args = parser.parse_args()
    p = Params()
    checks = Checks()
    rng = np.random.default_rng(3)
    check_package(p, checks)
    check_cordic(p, checks, rng)
    check_solve(p, checks, rng)
    check_clean_tones(p, checks, rng)
    check_nco(p, checks)
    check_pow4(p, checks)
    check_block(p, checks)
    for line in check_threshold_and_scaling(p, checks, args.bursts):
        print(line)
    print(f"{checks.passed} passed, {checks.failed} failed")
    return 1 if checks.failed else 0


if __name__ == "__main__":
    sys.exit(main())
