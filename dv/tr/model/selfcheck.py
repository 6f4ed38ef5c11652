import math
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import trchannel as tc  # noqa: E402
import trfloat  # noqa: E402
import trmodel as tm  # noqa: E402
import trparams  # noqa: E402
import trref  # noqa: E402

failures = []


def check(name, ok, detail=""):
    print(f"{'PASS' if ok else 'FAIL'} {name}" + (f" ({detail})" if detail else ""))
    if not ok:
        failures.append(name)


# parameters

def check_params():
    for name, sizes in trparams.BUILDS.items():
        p = trparams.TrParams(**sizes)
        pkg = trparams.parse_package(**sizes)
        mine = p.pkg_values()
        wrong = [(k, v, pkg.get(k)) for k, v in mine.items() if pkg.get(k) != v]
        extra = [k for k in pkg if not k.startswith("_") and k not in mine]
        check(f"params {name}: bcr_tr_pkg mirrored", not wrong and not extra,
              f"differ {wrong[:4]}, not mirrored {extra[:4]}" if wrong or extra else
              f"{len(mine)} constants, latency {p.latency}")
        widths = pkg["_widths"]
        srec_bits = sum(w for _, w in p.srec_fields)
        erec_bits = sum(w for _, w in p.erec_fields)
        check(f"params {name}: record fields", widths["tr_srec_t"] == srec_bits
              and widths["tr_erec_t"] == erec_bits and widths["tr_grant_t"] == p.grant_w,
              f"start {srec_bits}, end {erec_bits} bits")


# tables

def parse_packed(text, name):
    m = re.search(name + r"\s*=\s*(.*?);", text, re.S)
    if not m:
        return None
    values = []
    for width, signed, base, digits in re.findall(r"(\d+)'(s?)([hdb])([0-9a-fA-F_]+)", m.group(1)):
        values.append(int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base]))
    # the first element of a packed array's pattern or concatenation is its highest index
    return values[::-1]


def check_tables():
    p = trparams.build("prod")
    table = trref.coef_table(p)
    check("coef: phase 0 is the unit impulse at tap 3",
          list(table[0]) == [0, 0, 0, 1 << p.coef_frac, 0, 0, 0, 0])
    mirror = all(table[ph, t] == table[p.ph - ph, p.taps - 1 - t]
                 for ph in range(1, p.ph) for t in range(p.taps))
    check("coef: phase p mirrors phase 64 - p", mirror)
    sums = table.sum(axis=1)
    check("coef: DC gain of every phase within 1% of unity", np.all(np.abs(sums - 1024) <= 10),
          f"sums {sums.min()} to {sums.max()}")
    fits = table.min() >= -(1 << (p.coef_w - 1)) and table.max() < (1 << (p.coef_w - 1))
    check("coef: fits TR_COEF_W", fits, f"{table.min()} to {table.max()}")
    # an independent evaluation of one entry
    x = 2 - 3 - 21 / 64
    w = np.i0(5 * math.sqrt(1 - (x / 4) ** 2)) / np.i0(5)
    ref = 1024 * math.sin(math.pi * x) / (math.pi * x) * w
    check("coef: entry (21, 2) from the formula", table[21, 2] == int(math.copysign(math.floor(abs(ref) + 0.5), ref)),
          f"{table[21, 2]} against {ref:.3f}")

    rsq = trref.rsq_table()
    ok = all(abs(rsq[i] - 2 ** 25 / math.sqrt((i + 0.5) * 2 ** 14)) <= 0.5 for i in rsq)
    check("rsq: table from the formula", ok and max(rsq.values()) < (1 << p.rsq_w))

    path = trparams.ROOT / "rtl" / "bcr_tr_coef_pkg.sv"
    if not path.exists():
        check("coef package: rtl/bcr_tr_coef_pkg.sv present", False, "missing")
        return
    text = path.read_text()
    coef = parse_packed(text, "TR_COEF")
    rsq_pkg = parse_packed(text, "TR_RSQ")
    mask = (1 << p.coef_w) - 1
    mine = [int(table[ph, t]) & mask for ph in range(p.ph) for t in range(p.taps)]
    check("coef package: TR_COEF equals the table from the formula", coef == mine,
          f"{len(coef or [])} entries")
    mine_rsq = [rsq.get(i, 0) for i in range(64)]
    check("coef package: TR_RSQ equals the table from the formula",
          rsq_pkg is not None and [rsq_pkg[i] for i in range(16, 64)] == mine_rsq[16:],
          f"{len(rsq_pkg or [])} entries")


def check_gain():
    # the Newton step from the 48-entry table is at most 0.14% low, and the shift truncates
    worst = 0.0
    for d in (128, 32):
        p = trparams.TrParams(lanes=64, w_max=128, d=d)
        energies = list(range(1, 300)) + list(np.unique(np.geomspace(300, (1 << p.e_w) - 1, 400).astype(int)))
        for energy in energies:
            for level in (1, 128, 511):
                g = trref.gain(p, int(energy), level)
                exact = min(65535.0, level * math.sqrt(d / 128) / math.sqrt(energy) * 4096)
                worst = max(worst, (abs(g - exact) - 1) / exact)
    p = trparams.build("prod")
    check("gain: unity within 0.1% at E = 16,384 and LEVEL 128", abs(trref.gain(p, 16384, 128) - 4096) <= 4,
          f"{trref.gain(p, 16384, 128)}")
    check("gain: within 1 LSB and 0.2% of LEVEL sqrt(D/128) / sqrt(E)", worst < 2e-3, f"worst {worst:.2e}")


def check_cordic():
    p = trparams.build("prod")
    rng = np.random.default_rng(3)
    worst_angle, worst_mag = 0.0, 0.0
    for _ in range(2000):
        x, y = (int(v) for v in rng.integers(-(1 << 23), 1 << 23, 2))
        mag, ang = trref.cordic(p, x, y)
        true = math.atan2(y, x) / (2 * math.pi) * (1 << 24)
        worst_angle = max(worst_angle, abs(trref.wrap_int(int(round(ang - true)), 24)))
        worst_mag = max(worst_mag, abs(mag / (trfloat.CORDIC_GAIN * math.hypot(x, y)) - 1))
    check("cordic: angle within 2^-14 turn, magnitude within 1e-4",
          worst_angle < 1024 and worst_mag < 1e-4, f"angle {worst_angle:.0f}, magnitude {worst_mag:.1e}")


def check_interp():
    p = trparams.build("l16")
    rng = np.random.default_rng(4)
    r = rng.integers(-512, 512, (4, 8 * p.spb))
    table = trref.coef_table(p)
    m0 = 3 * p.lanes + 5
    g0 = trref.first_out(p, m0)
    sh, ph = trref.beat_shift(p, m0, 0, g0)
    y = trref.interpolate(p, r, g0, sh, ph, p.g_unity, table)
    check("interp: phase 0 at unit gain gives the samples at the symbol centres",
          ph == 0 and np.array_equal(y, r[:, 2 * m0 + 2 * np.arange(p.lanes)]))
    y2 = trref.interpolate(p, r, g0, sh, ph, 2 * p.g_unity, table)
    check("interp: gain 2 doubles and saturates", np.array_equal(y2, np.clip(2 * y, -512, 511)))


# detection and timing against the channel

def clean_bursts(p, count, snr_db, seed, levels=(-12.0, 0.0), **draw):
    table = trref.coef_table(p)
    out = []
    for i in range(count):
        ch = tc.TrChannel(seed, f"clean{p.lanes}-{i}", p.lanes, 40)
        pat = tc.random_pattern(ch.rng, p.d)
        half = min(p.w_max, 24)
        t0 = 8 * p.lanes + half
        start = t0 + ch.rng.uniform(-half + 0.5, half - 0.5)
        length = p.d + 6 * p.lanes
        truth = ch.add_burst(tc.BurstSpec(start=start, length=length + 8, pattern=pat,
                                          level_db=levels[i % len(levels)], snr_db=snr_db,
                                          draw=ch.draw(**draw), noise_margin=2 * half + 64))
        r = ch.samples_int()
        res = trref.burst(p, r, t0, half, length, pat, p.thr_reset, p.level_reset, 8, table)
        flt = trfloat.burst(p, r, t0, half, length, pat, p.thr_reset, p.level_reset, 8)
        out.append((truth, res, flt, r))
    return out


def check_channel():
    # the l16 tone sums 4 times fewer samples a beat; at 0.5% and 1% the gain allows for the
    # rounding of e at -12 dB with D = 128 and D = 32
    for build, timing_tol, gain_tol in (("prod", 0.05, 5e-3), ("l16", 0.15, 1e-2)):
        p = trparams.build(build)
        runs = clean_bursts(p, 12, 30.0, 5)
        exact = sum(1 for t, res, _, _ in runs if res["found"] and res["m0"] == t.first)
        errors = np.array([trfloat.wrap1(res["phi"][0] / 65536 - t.phase) for t, res, _, _ in runs])
        check(f"channel {build}: 30 dB bursts at -12 and 0 dB found with the exact start symbol",
              exact == len(runs), f"{exact} of {len(runs)}")
        check(f"channel {build}: timing error at 30 dB within {timing_tol} symbol",
              np.abs(errors).max() < timing_tol,
              f"mean {errors.mean():+.4f}, largest {np.abs(errors).max():.4f}")
        rms = []
        for t, res, _, _ in runs:
            y = np.concatenate([b.ravel() for b in res["out"]])[:4 * res["length"]]
            rms.append(20 * math.log10(np.sqrt(np.mean(y.astype(float) ** 2)) / p.level_reset))
        check(f"channel {build}: output level within 0.5 dB of LEVEL", max(abs(v) for v in rms) < 0.5,
              f"{min(rms):+.2f} to {max(rms):+.2f} dB")
        same = sum(1 for _, res, flt, _ in runs if flt["found"] and flt["m0"] == res["m0"])
        dphi = max(abs(trfloat.wrap1(res["phi"][j] / 65536 - flt["phi"][j])) for _, res, flt, _ in runs
                   for j in range(len(res["phi"])))
        dgain = max(abs(res["gain"] / 4096 / flt["gain"] - 1) for _, res, flt, _ in runs)
        check(f"float {build}: same start symbol, phase within 0.01 symbol, gain within {gain_tol:.1%}",
              same == len(runs) and dphi < 0.01 and dgain < gain_tol,
              f"{same} of {len(runs)}, phase {dphi:.4f}, gain {dgain:.1e}")

    # the tone alone: its phase against the channel's sampling phase, no fiber
    p = trparams.build("prod")
    runs = clean_bursts(p, 8, None, 6, levels=(-6.0,), dgd=0.0, dispersion=0.0)
    ok = all(res["tone"][0]["strong"] and abs(trfloat.wrap1(res["tone"][0]["pt"] / 65536 - t.phase)) < 0.02
             for t, res, _, _ in runs)
    check("tone: trace phase follows the true sampling phase, same sign", ok)
    runs = clean_bursts(p, 8, 20.0, 7, levels=(-6.0,), dgd=15e-12)
    ok = all(res["found"] and res["m0"] == t.first for t, res, _, _ in runs)
    dets = sum(1 for _, res, _, _ in runs if not res["tone"][0]["strong"] and not res["tone"][0]["weak"])
    errors = [abs(trfloat.wrap1(res["phi"][0] / 65536 - t.phase)) for t, res, _, _ in runs]
    check("tone: DGD 15 ps takes the determinant, exact start symbol, error within 0.1 symbol",
          ok and dets >= 6 and max(errors) < 0.1, f"determinant in {dets} of 8, largest {max(errors):.3f}")


def check_not_found():
    p = trparams.build("l16")
    r = np.zeros((4, 40 * p.spb), dtype=np.int64)
    pat = np.arange(p.d) % 16
    res = trref.burst(p, r, 10 * p.lanes, 8, p.d, pat, p.thr_reset, 200, 4)
    ok = (not res["found"] and res["m0"] == 10 * p.lanes and res["gain"] == 4096 and res["offset"] == 0
          and all(v == 0 for v in res["phi"]) and res["metric"] == 0 and res["energy"] == 0)
    check("not found: zeros give m0 = T0, phase 0, unit gain, zero record fields", ok)
    y = res["out"][0]
    check("not found: the output is the input at the granted symbols", np.all(y == 0))
    p = trparams.build("prod")
    ch = tc.TrChannel(9, "noise windows", p.lanes, 4)
    found, ratios = 0, []
    for i in range(200):
        rms = tc.level_amplitude(-12.0 * (i % 2))
        n = ch.filtered_noise(12 * p.spb, 2 * rms * rms)
        r = tc.quantize(np.stack([n[0].real, n[0].imag, n[1].real, n[1].imag]))
        det = trref.detect(p, r, 2 * 300, 2 * 556, tc.random_pattern(ch.rng, p.d), p.thr_reset)
        found += det["found"]
        ratios.append(det["metric"] / det["energy"] ** 2)
    # 513 candidates of mean |C|^2 / E^2 = 2 (D - 1) 8 / (4 D)^2 put the median of the largest near 0.048
    median = float(np.median(ratios))
    check("not found: noise windows at D = 128, -12 and 0 dB: peak metric as expected, at most one found",
          found <= 1 and 0.040 < median < 0.058, f"{found} of 200 found, median |C|^2/E^2 {median:.4f}")


# cycle model rules

def grant_model(p, grants, cycles=200, rst=None):
    stim = tm.Stim.make(p, cycles)
    if rst:
        for c in rst:
            stim.rst_n[c] = 0
    stim.grants = grants
    model = tm.Model(stim)
    exp = model.run()
    return model, exp


def check_grants():
    p = trparams.build("l16")
    # beat index at cycle c is c - 4; FB = (T0 - W - 2) // 16
    def t0_for(fb, half=4):
        return fb * p.lanes + half + 2

    first = t0_for(30)
    lb0 = trref.span_beats(p, first, 4, p.d)[1]
    fb_next = lb0 + p.span_gap
    g = [tm.Grant(10, 1, first, p.d, 4),               # accepted
         tm.Grant(11, 2, t0_for(40), p.d - 1, 4),      # range
         tm.Grant(12, 3, t0_for(40), p.d, 0),          # range
         tm.Grant(13, 4, t0_for(40), p.d, p.w_max + 1),  # range
         tm.Grant(14, 5, t0_for(11), p.d, 4),          # late: now 10, FB 11
         tm.Grant(15, 6, first, p.d, 4),               # order: same T0
         tm.Grant(16, 7, t0_for(lb0 + 2), p.d, 4),     # overlap: two beats after LB
         tm.Grant(fb_next + 2, 8, t0_for(fb_next), p.d, 4)]  # accepted at FB - now = 2
    m, exp = grant_model(p, g)
    reasons = [r["reason"] for r in m.refused]
    check("grants: range, late, order and overlap refused",
          reasons == ["range", "range", "range", "late", "order", "overlap"], f"{reasons}")
    check("grants: accepted at FB - now = 2 and at TR_SPAN_GAP, numbered from zero",
          [b["seq"] for b in m.bursts] == [0, 1] and [b["src"] for b in m.bursts] == [1, 8])
    check("grants: o_g_tready low in reset and the first cycle after it",
          exp.tready[0] is None and exp.tready[1:4] == [0, 0, 0] and exp.tready[4] == 0 and exp.tready[5] == 1)

    # queue of sixteen: the seventeenth waits until a window starts
    g = [tm.Grant(6 + k, k, t0_for(40 + 6 * k), p.d, 4) for k in range(18)]
    m, exp = grant_model(p, g, cycles=260)
    # the first window starts at beat 40 (cycle 44) and its entry is free from cycle 46
    low = [c for c in range(5, 47) if exp.tready[c] == 0]
    check("grants: queue full after sixteen, free two cycles after the first window starts",
          low == list(range(22, 46)), f"tready low in cycles {low[:1]}..{low[-1:]}")

    # the first grant after a reset has no order or overlap check
    g = [tm.Grant(8, 1, t0_for(30), p.d, 4), tm.Grant(60, 2, t0_for(30), p.d, 4)]
    m, exp = grant_model(p, g, cycles=200, rst=[50, 51])
    live = [b for b in m.bursts if not b.get("dropped")]
    check("grants: after a reset, same T0 accepted, sequence from zero, earlier burst dropped",
          len(m.bursts) == 2 and m.bursts[0].get("dropped") and live[0]["seq"] == 0 and not m.refused)


def check_framing():
    p = trparams.build("l16")
    ch = tc.TrChannel(2, "framing", p.lanes, 120)
    pat = tc.random_pattern(ch.rng, p.d)
    t0 = 20 * p.lanes + 6
    length = 3 * p.lanes + 5
    ch.add_burst(tc.BurstSpec(start=4 * p.lanes + t0 + 2.3, length=length + 4, pattern=pat,
                              level_db=-3, snr_db=25, noise_margin=40))
    stim = tm.Stim.make(p, 120, ch.samples_int())
    words = trref.pattern_words(pat)
    stim.apb = [tm.Access(4 + 2 * w, True, tm.ADDR_PATTERN + 4 * w, v) for w, v in enumerate(words)]
    stim.apb.append(tm.Access(4 + 2 * len(words), True, tm.ADDR_PAT_COMMIT, 1))
    stim.grants = [tm.Grant(12, 9, t0, length, 6)]
    model = tm.Model(stim)
    exp = model.run()
    b = model.bursts[0]
    cycles = sorted(exp.out)
    first = cycles[0]
    ok = (b["found"] and cycles == list(range(first, first + 4)) and first == 4 + b["g0"] + p.latency)
    tusers = [exp.out[c][0] for c in cycles]
    want = [p.pack_tuser(1, 9, p.lanes), p.pack_tuser(0, 9, p.lanes), p.pack_tuser(0, 9, p.lanes),
            p.pack_tuser(0, 9, 5)]
    lasts = [exp.out[c][1] for c in cycles]
    tail = exp.out[cycles[-1]][2] >> (2 * p.sym_w * 5)
    tail_y = (exp.out[cycles[-1]][2] >> (2 * p.sym_w * p.lanes)) >> (2 * p.sym_w * 5)
    check("framing: J consecutive beats at cyc(g_j) + TR_LATENCY", ok, f"cycles {cycles}")
    check("framing: tuser start, source, lanes and tlast on the last beat",
          tusers == want and lasts == [0, 0, 0, 1])
    check("framing: lanes past the count are zero in the last beat",
          (tail & ((1 << (2 * p.sym_w * (p.lanes - 5))) - 1)) == 0 and tail_y == 0)
    check("framing: both records with their beats", sorted(exp.srec) == [first] and sorted(exp.erec) == [cycles[-1]])

    # settings: a write completing the cycle before beat FB is seen, one in that cycle is not
    fb = trref.span_beats(p, t0, 6, length)[0]
    for access, seen in ((4 + fb - 2, True), (4 + fb - 1, False)):
        stim.apb = stim.apb[:len(words) + 1] + [tm.Access(access, True, tm.ADDR_LEVEL, 300)]
        model = tm.Model(stim)
        model.run()
        got = model.bursts[0]["level"] == 300
        check(f"settings: LEVEL write completing {'before' if seen else 'in'} the cycle of beat FB "
              f"{'seen' if seen else 'not seen'}", got == seen)


def check_registers():
    p = trparams.build("prod")
    stim = tm.Stim.make(p, 120)
    stim.valid[30] = 0
    stim.apb = [tm.Access(4, False, tm.ADDR_ID), tm.Access(6, False, tm.ADDR_PARAMS),
                tm.Access(8, False, tm.ADDR_THR), tm.Access(10, True, tm.ADDR_LEVEL, 0),
                tm.Access(12, True, tm.ADDR_SMOOTH, 9), tm.Access(14, False, tm.ADDR_TIME),
                tm.Access(16, True, tm.ADDR_THR, 0x1_0000), tm.Access(18, True, tm.ADDR_THR, 5, strb=7),
                tm.Access(20, False, 0x01C), tm.Access(32, False, tm.ADDR_COUNTERS + 32),
                tm.Access(50, False, tm.ADDR_COUNTERS + 32), tm.Access(52, False, tm.ADDR_STATUS),
                tm.Access(54, True, tm.ADDR_STATUS, 1 << 6), tm.Access(56, False, tm.ADDR_STATUS)]
    model = tm.Model(stim)
    exp = model.run()
    a = exp.apb
    check("registers: ID, PARAMS and THR reset values",
          a[0]["a"] == 0x42540001 and a[1]["a"] == 64 | 128 << 8 | 128 << 16 and a[2]["a"] == 0x1E00)
    check("registers: illegal LEVEL, SMOOTH, THR and strobe writes return PSLVERR",
          [a[k]["err"] for k in (3, 4, 6, 7)] == [1, 1, 1, 1])
    check("registers: TIME is the timestamp of the access cycle", a[5]["a"] == 64 * (15 - 4))
    check("registers: unmapped read returns zero with PSLVERR", a[8]["err"] == 1 and a[8]["a"] == 0)
    check("registers: GAPS read near its event is a range, later exact",
          (a[9]["kind"], a[9]["a"], a[9]["b"]) == ("range", 0, 1) and (a[10]["a"], a[10]["b"]) == (1, 1))
    check("registers: STATUS GAP set, then cleared by W1C",
          a[11]["a"] == 1 << 6 and a[11]["b"] & (1 << 6) and a[13]["a"] == 0 and a[13]["b"] & (1 << 6))


def check_drift():
    p = trparams.build("l16")
    ch = tc.TrChannel(3, "drift", p.lanes, 120)
    pat = tc.random_pattern(ch.rng, p.d)
    length = 60 * p.lanes
    draw = ch.draw(dgd=0.0, dispersion=0.0, offset=0.0)
    ch.add_burst(tc.BurstSpec(start=10 * p.lanes + 0.4, length=length + 8, pattern=pat, level_db=-2,
                              snr_db=30, ppm=2.5e6 / length, draw=draw, noise_margin=40))
    r = ch.samples_int()
    res = trref.burst(p, r, 10 * p.lanes, 4, length, pat, p.thr_reset, 128, 2)
    phi = np.array(res["phi"])
    check("drift: limit reached and held at one symbol, flagged",
          res["limit"] and abs(res["drift"]) == 1 << 16 and np.all(np.abs(phi - phi[0]) <= 1 << 16))


def main():
    check_params()
    check_tables()
    check_gain()
    check_cordic()
    check_interp()
    check_not_found()
    check_grants()
    check_framing()
    check_registers()
    check_drift()
    check_channel()
    print(f"{'FAIL' if failures else 'PASS'} Bursa-TR model self-check: {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
