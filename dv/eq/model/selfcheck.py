import sys
import tempfile
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import eqmodel  # noqa: E402
import eqref  # noqa: E402
from eqparams import EqParams  # noqa: E402

# Tap error against the double-precision solve, in tap LSBs (2^-TAP_FRAC): half an LSB of
# rounding plus a first-order bound of the 18-bit mantissas, DIM truncations of 2^-17 each,
# scaled by the condition number and the largest tap.
def tap_tolerance(cond, dim, largest):
    return 0.5 + cond * dim * 2.0 ** -17 * largest


# Coarse offset, turns per symbol. Against the true offset of a tone rounded to integers:
# 0.01 turn of drift over a training of 512 at M = 16, and 1e-4 in every case (lag 1 alone
# at T = 64 is limited by the rounding of the samples). Against the angles of the same
# integer sums in double precision: the CORDIC residual after 16 steps, atan(2^-15), and
# the truncation in each of its steps, about 5e-6 turn each.
STEP_TOL_PRODUCTION = 2e-5
STEP_TOL_ANY = 1e-4
STEP_TOL_ANGLES = 1.5e-5

failures = []


def check(name, ok, detail=""):
    print(f"{'PASS' if ok else 'FAIL'} {name}" + (f" ({detail})" if detail else ""))
    if not ok:
        failures.append(name)


def random_burst(rng, length, scale=None):
    if scale is None:
        return rng.integers(-512, 512, size=(4, length), dtype=np.int64)
    return np.clip(np.round(rng.normal(0, scale, size=(4, length))), -512, 511).astype(np.int64)


def channel_burst(rng, d, length, k, offset=0.0, noise=4.0, amp=128.0):
    # training then QPSK payload at a carrier offset, through a random 4x4 real filter of
    # span up to 3 as the receiver's front end
    sym = np.concatenate([d, 1 - 2 * rng.integers(0, 2, size=(4, length - d.shape[1]))], axis=1)
    rotation = np.exp(2j * np.pi * offset * np.arange(length))
    r = amp * np.stack([sym[0] + 1j * sym[1], sym[2] + 1j * sym[3]]) * rotation
    tribs = np.stack([r[0].real, r[0].imag, r[1].real, r[1].imag])
    span = min(k, 3)
    taps = rng.normal(0, 0.15, size=(4, 4, span))
    taps[np.arange(4), np.arange(4), span // 2] += 1.0
    x = np.zeros((4, length))
    for c in range(4):
        for a in range(4):
            x[c] += np.convolve(tribs[a], taps[c, a], mode="same")
    x += rng.normal(0, noise, size=(4, length))
    return np.clip(np.round(x), -512, 511).astype(np.int64)


# derived constants

def check_params():
    p = EqParams()
    figures = {"acq(512,16)": (p.acq_cycles(512, 16), 196), "EQ_DELAY_BEATS": (p.eq_delay_beats, 228),
               "EQ_DELAY_LIMIT": (p.eq_delay_limit, 224), "EQ_LATENCY": (p.eq_latency, 232),
               "EQ_REC_W": (p.eq_rec_w, 72), "TAP_WORDS": (p.tap_words, 42), "SET_W": (p.set_w, 1344),
               "decision after training": (p.eligible_lat + p.acq_cycles(512, 16), 200),
               "TUSER_IN_W": (p.tuser_in_w, 16), "BEAT_W": (p.beat_w, 2560)}
    bad = [f"{name} {got} != {want}" for name, (got, want) in figures.items() if got != want]
    check("production constants match the specification figures", not bad, "; ".join(bad))
    seen = sorted(p.r_index(a, b, l) for l in range(p.ntaps) for a in range(4) for b in range(4)
                  if l or a <= b)
    check("r_index covers 0..R_CORRS-1 once", seen == list(range(p.r_corrs)))


# integer sums against float64 of the same formulas

def float_foe(x, d, t, m):
    x = x[:, :t].astype(np.float64)
    d = d[:, :t].astype(np.float64)
    rx, ry = x[0] + 1j * x[1], x[2] + 1j * x[3]
    dx, dy = d[0] + 1j * d[1], d[2] + 1j * d[3]
    c0 = 2 * float(np.sum(np.abs(rx) ** 2 + np.abs(ry) ** 2))
    sums = []
    for lag in range(1, m + 1):
        delta = (dx[lag:] * np.conj(dx[:-lag]) + dy[lag:] * np.conj(dy[:-lag])) / 2
        g = rx[lag:] * np.conj(rx[:-lag]) + ry[lag:] * np.conj(ry[:-lag])
        sums.append(np.sum(np.conj(delta) * g))
    return c0, sums


def float_r(x, t, k):
    x = x[:, :t].astype(np.float64)
    out = {}
    for l in range(k):
        for a in range(4):
            for b in range(4):
                out[(a, b, l)] = float(np.dot(x[a, :t - l], x[b, l:t]))
    return out


def float_p(x, tgt, t, k):
    half = (k - 1) // 2
    xs = np.zeros((4, t + 2 * half))
    xs[:, half:half + t] = x[:, :t]
    out = {}
    for a in range(4):
        for n in range(k):
            for c in range(4):
                out[(a, n, c)] = float(np.dot(xs[a, n:n + t], tgt[c].astype(np.float64)))
    return out


def check_sums(rng):
    p = EqParams()
    k = p.ntaps
    bad = []
    cases = [(512, 16, None), (512, 1, None), (64, 5, None), (256, 16, 150.0)]
    for t, m, scale in cases:
        x = random_burst(rng, t + 40, scale)
        d = eqref.ref_to_d(rng.integers(0, 16, t))
        c0, sums = eqref.foe_sums(x, d, t, m)
        fc0, fsums = float_foe(x, d, t, m)
        if c0 != fc0 or any(complex(*s) != f for s, f in zip(sums, fsums)):
            bad.append(f"foe T={t} M={m}")
        rl = eqref.r_corrs(x, t, k)
        fr = float_r(x, t, k)
        if any(rl[p.r_index(a, b, l)] != v for (a, b, l), v in fr.items()):
            bad.append(f"R T={t}")
        tgt = eqref.target(d, int(rng.integers(-2 ** 31, 2 ** 31)), int(rng.integers(1, 256)), t)
        pl = eqref.p_corrs(x, tgt, t, k)
        fp = float_p(x, tgt, t, k)
        if any(pl[p.p_index(a, n, c)] != v for (a, n, c), v in fp.items()):
            bad.append(f"P T={t}")
        if eqref.energy(tgt) != float(np.sum(tgt.astype(np.float64) ** 2)):
            bad.append(f"E_t T={t}")
    check("integer sums equal float64 of the same formulas", not bad, ", ".join(bad))

    # full scale, the widths of the package
    t = p.t_max
    d = eqref.ref_to_d(rng.integers(0, 16, t))
    x = -512 * d
    c0, sums = eqref.foe_sums(x, d, t, p.m_max)
    rl = eqref.r_corrs(x, t, k)
    tgt = eqref.target(d, 0, 255, t)
    pl = eqref.p_corrs(-512 * np.sign(tgt), tgt, t, k)
    # C(0) and E_t are unsigned, the rest signed
    need = [(c0.bit_length(), p.foe_c0_w),
            (eqref.nb(max(max(abs(a), abs(b)) for a, b in sums)) + 1, p.foe_acc_w),
            (eqref.nb(max(abs(v) for v in rl)) + 1, p.r_w), (eqref.nb(max(abs(v) for v in pl)) + 1, p.p_w),
            (eqref.energy(tgt).bit_length(), p.et_w)]
    check("full-scale sums fit their widths", all(bits <= width for bits, width in need),
          ", ".join(f"{bits}/{width} bits" for bits, width in need))


# elimination and taps against numpy.linalg.solve

def float_taps(rl, pl, lam, k):
    r = np.array(eqref.r_matrix(rl, k), dtype=np.float64) + lam * np.eye(4 * k)
    pm = np.array(eqref.p_matrix(pl, k), dtype=np.float64)
    return np.linalg.solve(r, pm) * (1 << eqref.TAP_FRAC), np.linalg.cond(r)


def check_taps(rng):
    worst, worst_recip, worst_exact, bad = -1.0, 0.0, 0.0, []
    for k in (3, 7, 15):
        for trial in range(6):
            t = [128, 256, 512][trial % 3]
            d = eqref.ref_to_d(rng.integers(0, 16, t))
            x = channel_burst(rng, d, t + 64, k, offset=rng.uniform(-0.1, 0.1), noise=[2.0, 8.0, 30.0][trial % 3])
            lam = [4096, 64, 1 << 19][trial % 3]
            c0, sums = eqref.foe_sums(x, d, t, 16)
            w = eqref.foe_step(c0, sums, 16)
            tgt = eqref.target(d, w, 128, t)
            rl, pl = eqref.r_corrs(x, t, k), eqref.p_corrs(x, tgt, t, k)
            gj, work = eqref.eliminate_work(rl, lam, k)
            flat, fit_ok, quality = eqref.taps(gj, pl, eqref.energy(tgt), 0x8000, k)
            wf, cond = float_taps(rl, pl, lam, k)
            wi = np.array(eqref.tap_matrix(gj, pl, k), dtype=np.float64)
            if not all(gj["pivot_ok"]) or cond > 1000 or np.abs(wf).max() > 2000:
                bad.append(f"K={k} trial {trial} outside the test range (cond {cond:.0f})")
                continue
            worst = max(worst, float(np.abs(wi - wf).max()) - tap_tolerance(cond, 4 * k, np.abs(wf).max()))

            # reciprocals against exact division, and each tap against its exact rational value
            dim = 4 * k
            pm = eqref.p_matrix(pl, k)
            for i in range(dim):
                pivot = int(work[i, i])
                normal = pivot << (eqref.GJ_W - 1 - gj["nb"][i])
                worst_recip = max(worst_recip, abs(float(Fraction(gj["q"][i] * normal, 1 << 33) - 1)))
                for c in range(4):
                    s = sum(gj["x"][i][j] * pm[j][c] for j in range(dim))
                    exact = Fraction(s << eqref.TAP_FRAC, pivot << (gj["sh0"] + eqref.GJ_ONE_SHIFT))
                    worst_exact = max(worst_exact, abs(float(exact) - wi[i, c]))
            ok_flat = all(flat[eqref.tap_index(c, a, n, k)] == wi[a * k + n, c]
                          for c in range(4) for a in range(4) for n in range(k))
            if not ok_flat:
                bad.append(f"K={k} flat order")
            if trial % 3 == 0 and not fit_ok:
                bad.append(f"K={k} clean channel failed the fit (quality {quality})")
    check("elimination taps match numpy.linalg.solve", worst <= 0 and not bad,
          f"worst error {worst:+.3f} LSB against its tolerance" + ("; " + ", ".join(bad) if bad else ""))
    check("reciprocals match exact division", worst_recip < 2.0 ** -16, f"worst relative {worst_recip:.2e}")
    # the truncated reciprocal is within 2^-16 of exact, on taps of up to 2^11 LSBs
    check("taps round the exact quotient of S by the pivot", worst_exact <= 0.5 + 2.0 ** -5,
          f"worst {worst_exact:.4f} LSB")

    # noise and zeros must not pass the default threshold
    k = 7
    t = 512
    d = eqref.ref_to_d(rng.integers(0, 16, t))
    passed = []
    for x in (random_burst(rng, t, 128.0), np.zeros((4, t), dtype=np.int64)):
        result = eqref.solve_job(x, d, t, 16, 128, 4096, 0x8000, k)
        passed.append(result["fit_ok"])
    check("noise and zero training fail the fit", not any(passed), f"passed {passed}")


# coarse offset on noiseless tones

def float_step(c0, sums, m):
    phi = [np.angle(complex(*v)) / (2 * np.pi) for v in sums[:m]]
    unwrapped = [0.0] * (m + 1)
    for lag in range(1, m + 1):
        if lag == 1:
            unwrapped[1] = phi[0]
            continue
        if lag == 2:
            pred = 2 * unwrapped[1]
        else:
            k = 2 * ((lag + 1) // 2) - 2
            pred = lag * sum(j * unwrapped[j] for j in range(1, k + 1)) / sum(j * j for j in range(1, k + 1))
        unwrapped[lag] = pred + (phi[lag - 1] - pred + 0.5) % 1.0 - 0.5
    return sum(j * unwrapped[j] for j in range(1, m + 1)) / sum(j * j for j in range(1, m + 1))


def check_foe(rng):
    worst, worst_production, worst_angles = 0.0, 0.0, 0.0
    for offset in np.concatenate([np.linspace(-0.45, 0.45, 19), rng.uniform(-0.45, 0.45, 10)]):
        for t, m in ((512, 16), (64, 1), (256, 7), (512, 1), (64, 16)):
            d = eqref.ref_to_d(rng.integers(0, 16, t))
            theta = rng.uniform(0, np.pi)
            jones = np.array([[np.cos(theta), -np.sin(theta)], [np.sin(theta), np.cos(theta)]])
            sym = np.stack([d[0] + 1j * d[1], d[2] + 1j * d[3]])
            r = 128 * (jones @ sym) * np.exp(2j * np.pi * offset * np.arange(t))
            x = np.round(np.stack([r[0].real, r[0].imag, r[1].real, r[1].imag])).astype(np.int64)
            c0, sums = eqref.foe_sums(x, d, t, m)
            w = eqref.foe_step(c0, sums, m)
            error = abs(w / 2.0 ** 32 - offset)
            worst = max(worst, error)
            if (t, m) == (512, 16):
                worst_production = max(worst_production, error)
            worst_angles = max(worst_angles, abs(w / 2.0 ** 32 - float_step(c0, sums, m)))
    check("coarse offset of noiseless tones, T = 512, M = 16", worst_production <= STEP_TOL_PRODUCTION,
          f"worst {worst_production:.2e} turn/symbol, tolerance {STEP_TOL_PRODUCTION:.0e}")
    check("coarse offset of noiseless tones, other T and M", worst <= STEP_TOL_ANY,
          f"worst {worst:.2e} turn/symbol, tolerance {STEP_TOL_ANY:.0e}")
    check("coarse offset against double-precision angles of the same sums", worst_angles <= STEP_TOL_ANGLES,
          f"worst {worst_angles:.2e} turn/symbol, tolerance {STEP_TOL_ANGLES:.1e}")


# filter against numpy convolution

def check_fir(rng):
    bad = []
    for k in (3, 7, 15):
        for length in (1, 5, 64, 777):
            x = random_burst(rng, length)
            flat = rng.integers(-2048, 2048, size=16 * k)
            got = eqref.fir(x, flat, k)
            w = np.asarray(flat, dtype=np.float64).reshape(4, 4, k)
            half = (k - 1) // 2
            for c in range(4):
                acc = np.zeros(length)
                for a in range(4):
                    acc += np.convolve(x[a].astype(np.float64), w[c, a, ::-1], mode="full")[half:half + length]
                ref = np.clip(np.floor((acc + 256) / 512), -512, 511)
                if not np.array_equal(ref, got[c]):
                    bad.append(f"K={k} L={length} c={c}")
            if not np.array_equal(eqref.fir(x, eqref.identity_set(k), k), x):
                bad.append(f"identity K={k} L={length}")
    check("filter equals numpy convolution", not bad, ", ".join(bad[:4]))


# block model: schedule, output timing and registers

def check_schedule():
    p = EqParams()
    acq = p.acq_cycles(512, 16)
    tb = 512 // p.lanes
    one = eqmodel.schedule(p, [dict(c=100, t=512, m=16, length=2000, last=131)])[0]
    decided_after_training = one["decided"] - (100 + tb - 1)
    check("idle engine decides 200 cycles after the training", decided_after_training == 200 and
          one["start"] == 100 + tb + 3, f"start {one['start']}, decided after {decided_after_training}")

    # bursts one job apart are all solved
    spaced = [dict(c=100 + k * acq, t=512, m=16, length=700, last=100 + k * acq + 10) for k in range(6)]
    plan = eqmodel.schedule(p, spaced)
    check("bursts ACQ apart are all solved", all(e["start"] is not None for e in plan),
          f"starts {[e['start'] for e in plan]}")

    # three bursts close together: the second waits in the other slot and is dropped when
    # it can no longer finish by the limit, the third finds no slot
    close = [dict(c=100 + 20 * k, t=512, m=16, length=700, last=100 + 20 * k + 10) for k in range(3)]
    plan = eqmodel.schedule(p, close)
    drop = 120 + p.eq_delay_limit - acq + 1
    ok = (plan[0]["start"] == 111 and plan[1]["drop"] == drop and plan[1]["release"] == drop + 1 and
          not plan[2]["admitted"])
    check("busy engine drops the waiting job at its limit", ok,
          f"drop {plan[1]['drop']} (want {drop}), third admitted {plan[2]['admitted']}")

    # a burst shorter than the training frees its slot 3 cycles after its last beat
    short = [dict(c=100, t=512, m=16, length=2000, last=131), dict(c=140, t=512, m=16, length=100, last=141),
             dict(c=143, t=512, m=16, length=100, last=144), dict(c=144, t=512, m=16, length=100, last=145)]
    plan = eqmodel.schedule(p, short)
    check("short burst frees its slot 3 cycles after its last beat",
          plan[1]["release"] == 144 and not plan[2]["admitted"] and plan[3]["admitted"],
          f"admitted {[e['admitted'] for e in plan]}")

    # a burst that arrives while a job runs waits in the other slot and starts in the cycle
    # the running job ends
    plan = eqmodel.schedule(p, [dict(c=100, t=64, m=4, length=700, last=110),
                                dict(c=180, t=64, m=4, length=700, last=190)])
    acq_small = p.acq_cycles(64, 4)
    check("waiting job starts when the engine frees", plan[1]["start"] == plan[0]["start"] + acq_small,
          f"starts {plan[0]['start']} and {plan[1]['start']}, ACQ {acq_small}")


def training_words(nibbles):
    return [sum(int(nibbles[8 * w + s]) << (4 * s) for s in range(8)) for w in range(len(nibbles) // 8)]


def add_burst(p, stim, cycle, x, src):
    length = x.shape[1]
    beats = -(-length // p.lanes)
    padded = np.zeros((4, beats * p.lanes), dtype=np.int64)
    padded[:, :length] = x
    for b in range(beats):
        last = b == beats - 1
        stim.beat(cycle + b, padded[:, b * p.lanes:(b + 1) * p.lanes], start=b == 0, src=src, last=last,
                  lanes=length - b * p.lanes if last else 0)
    return cycle + beats


def check_block(rng, out_dir, p):
    build = f"LANES = {p.lanes}, NTAPS = {p.ntaps}"
    t = 256
    nibbles = rng.integers(0, 16, t)
    d = eqref.ref_to_d(nibbles)
    apb = [eqmodel.Access(2 * w, 1, 0x800 + 4 * w, v) for w, v in enumerate(training_words(nibbles))]
    apb.append(eqmodel.Access(200, 1, 0x008, t | (16 << 16)))
    apb.append(eqmodel.Access(202, 1, 0x00C, 0))
    apb.append(eqmodel.Access(204, 0, 0x000))
    apb.append(eqmodel.Access(206, 0, 0x004))
    apb.append(eqmodel.Access(208, 0, 0x008))
    apb.append(eqmodel.Access(210, 0, 0x3FC))
    stim = eqmodel.Stim.idle(300)

    # a clean burst, then one shorter than the training from another source
    offset = 0.013
    length = 1500
    clean = channel_burst(rng, d, length, p.ntaps, offset=offset, noise=3.0)
    end = add_burst(p, stim, 300, clean, 7)
    short = random_burst(rng, 150, 100.0)
    add_burst(p, stim, end + p.eq_latency, short, 8)
    stim.extend(p.eq_latency + 300)
    model = eqmodel.write_vectors(p, stim, apb, out_dir)

    reads = {a.addr: (a.rdata, a.err) for a in apb if not a.write}
    params = 0x10080740 if p.lanes == 64 else p.lanes | (p.ntaps << 8) | (p.t_max // 64) << 16 | (p.m_max << 24)
    check(f"register reads, {build}", reads[0x000] == (0x42450100, 0) and reads[0x004] == (params, 0) and
          reads[0x008] == (t | (16 << 16), 0) and reads[0x3FC] == (0, 1) and
          [a.err for a in apb if a.addr == 0x00C] == [1], str(reads))

    first, second = model.bursts
    rows = [o for o in model.out if o[0] < end + p.eq_latency + p.eq_latency]
    timing_ok = [o[0] for o in rows] == [c + p.eq_latency for c in first.beat_cycles]
    start_flag, src, lanes = p.unpack_tuser(rows[-1][2])
    check(f"output beats leave EQ_LATENCY after input, {build}", timing_ok and rows[-1][1] == 1 and
          lanes == length - (len(first.beat_cycles) - 1) * p.lanes and src == 7 and
          p.unpack_tuser(rows[0][2])[0] == 1)

    record = p.unpack_record(dict(model.records)[300 + p.eq_latency])
    step_error = abs(eqref.sat_int(record["step"] - (1 << 32) if record["step"] >> 31 else record["step"], 32)
                     / 2.0 ** 32 - offset)
    check(f"clean burst is solved, {build}", record["kind"] == eqmodel.KIND_NEW and record["reason"] == 0 and
          step_error < 1e-4, f"record {record}")

    # the equalized training, derotated by the true offset, is close to A d
    y = np.zeros((4, len(rows) * p.lanes))
    for index, (_, _, _, data) in enumerate(rows):
        value = int(data, 16)
        for pol in range(2):
            for lane in range(p.lanes):
                sym = (value >> (20 * (pol * p.lanes + lane))) & 0xFFFFF
                i, q = sym & 0x3FF, sym >> 10
                y[2 * pol, index * p.lanes + lane] = i - 1024 * (i >> 9)
                y[2 * pol + 1, index * p.lanes + lane] = q - 1024 * (q >> 9)
    out = np.stack([y[0] + 1j * y[1], y[2] + 1j * y[3]])[:, :t]
    out *= np.exp(-2j * np.pi * offset * np.arange(t))
    ideal = 128 * np.stack([d[0] + 1j * d[1], d[2] + 1j * d[3]])
    snr = 10 * np.log10(np.mean(np.abs(ideal) ** 2) / np.mean(np.abs(out - ideal) ** 2))
    check(f"equalized training matches the target, {build}", snr > 20, f"{snr:.1f} dB")

    rows = [o for o in model.out if o[0] >= end + p.eq_latency + p.eq_latency]
    got = np.array([[int(data[-5 * (lane + 1):len(data) - 5 * lane], 16) for lane in range(p.lanes)]
                    for _, _, _, data in rows]).reshape(-1)[:150]
    want = (short[0] & 0x3FF) | ((short[1] & 0x3FF) << 10)
    record = p.unpack_record(dict(model.records)[end + p.eq_latency + p.eq_latency])
    check(f"short burst passes through the identity set, {build}", np.array_equal(got, want) and
          record["kind"] == eqmodel.KIND_IDENTITY and record["reason"] == eqmodel.REASON_SHORT and
          second.seq == 1, f"record {record}")


def check_registers(out_dir):
    p = EqParams()
    stim = eqmodel.Stim.idle(400)
    stim.beat(100, np.ones((4, p.lanes), dtype=np.int64), start=1, src=3, last=1, lanes=10)
    stim.beat(104, np.ones((4, p.lanes), dtype=np.int64))
    access = eqmodel.Access
    # (access, expected PSLVERR, expected read data or None for a write or an unchecked read)
    plan = [(access(10, 1, 0x024, 0x7F), 0, None), (access(12, 1, 0x024, 0x80), 1, None),
            (access(14, 0, 0x024), 0, 0x7F), (access(16, 1, 0x008, 0x00100064), 1, None),
            (access(18, 1, 0x008, 0x00110200), 1, None), (access(20, 1, 0x008, 0x00000200), 1, None),
            (access(22, 0, 0x008), 0, 0x00100200), (access(24, 1, 0x000, 0), 1, None),
            (access(26, 1, 0x080, 0x000), 1, None), (access(34, 1, 0x080, 0x103), 0, None),
            (access(42, 0, 0x084), 0, 0), (access(44, 0, 0x080), 0, 0x103), (access(46, 0, 0x900), 1, 0),
            (access(48, 1, 0x00C, 0), 1, None), (access(50, 1, 0x00C, 0x100), 1, None),
            (access(98, 0, 0x100), 0, None), (access(110, 0, 0x100), 0, 1), (access(112, 0, 0x118), 0, 1),
            (access(120, 0, 0x020), 0, 0x01), (access(122, 1, 0x020, 0x01), 0, None),
            (access(124, 0, 0x020), 0, 0), (access(126, 1, 0x018, 2), 1, None),
            (access(128, 1, 0x010, 0xFFFFF), 0, None), (access(130, 0, 0x010), 0, 0xFFFFF),
            (access(132, 0, 0x002), 1, 0)]
    apb = [entry[0] for entry in plan]
    eqmodel.write_vectors(p, stim, apb, out_dir)
    bad = [f"0x{a.addr:03x} at {a.cycle}: err {a.err} data {a.rdata}" for a, err, data in plan
           if a.err != err or (not a.write and a.rdata != data)]
    check("register access rules", not bad, "; ".join(bad))


def main():
    rng = np.random.default_rng(20261220)
    check_params()
    check_sums(rng)
    check_taps(rng)
    check_foe(rng)
    check_fir(rng)
    check_schedule()
    with tempfile.TemporaryDirectory() as out_dir:
        check_registers(out_dir)
    for build in (EqParams(), EqParams(lanes=16, ntaps=15)):
        with tempfile.TemporaryDirectory() as out_dir:
            check_block(rng, sys.argv[1] if len(sys.argv) > 1 else out_dir, build)
    if failures:
        print(f"{len(failures)} check(s) failed")
        sys.exit(1)
    print("all checks passed")


if __name__ == "__main__":
    main()
