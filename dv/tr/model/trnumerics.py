import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import trchannel as tc  # noqa: E402
import trparams  # noqa: E402
import trref  # noqa: E402


def noise_windows(p, count, seed, half):
    """the metric at the peak over E^2, with 16 fraction bits, of windows of noise alone"""
    ch = tc.TrChannel(seed, "numerics noise", p.lanes, 8)
    ratios = []
    for _ in range(count):
        rms = tc.level_amplitude(ch.rng.uniform(-12, 0))
        n = ch.filtered_noise(4 * half + 2 * p.d + 20, 2 * rms * rms)
        r = tc.quantize(np.stack([n[0].real, n[0].imag, n[1].real, n[1].imag]))
        det = trref.detect(p, r, 4, 4 + 4 * half, tc.random_pattern(ch.rng, p.d), p.thr_reset)
        ratios.append(det["metric"] * 65536 / max(det["energy"], 1) ** 2)
    return np.array(ratios)


def burst_ratios(p, count, seed, half, snr_db, **draw):
    ch_name = "numerics bursts " + " ".join(f"{k}={v}" for k, v in sorted(draw.items()))
    frac = draw.pop("frac", None)
    ratios, exact = [], 0
    for i in range(count):
        ch = tc.TrChannel(seed, f"{ch_name} {i}", p.lanes, 12)
        pat = tc.random_pattern(ch.rng, p.d)
        t0 = 300
        start = t0 + ch.rng.integers(-half + 1, half - 1) + (ch.rng.uniform(0, 1) if frac is None else frac)
        spec = tc.BurstSpec(start=start, length=p.d + 64, pattern=pat, level_db=ch.rng.uniform(-12, 0),
                            snr_db=snr_db, draw=ch.draw(**draw), noise_margin=2 * half + 100)
        truth = ch.add_burst(spec)
        det = trref.detect(p, ch.samples_int(), 2 * (t0 - half), 2 * (t0 + half), pat, p.thr_reset)
        ratios.append(det["metric"] * 65536 / det["energy"] ** 2)
        exact += abs(det["x"] / 64 - truth.start) < 0.5
    return np.array(ratios), exact


def timing(p, count, seed, snr_db, **draw):
    table = trref.coef_table(p)
    errors, rules, levels = [], {"weak": 0, "trace": 0, "det": 0}, []
    for i in range(count):
        ch = tc.TrChannel(seed, f"numerics timing {snr_db} {sorted(draw.items())} {i}", p.lanes, 60)
        pat = tc.random_pattern(ch.rng, p.d)
        t0, half, length = 1000, 64, 640
        level = (-12.0, 0.0)[i % 2]
        start = t0 + ch.rng.uniform(-half + 1, half - 1)
        ch.add_burst(tc.BurstSpec(start=start, length=length + 8, pattern=pat, level_db=level,
                                  snr_db=snr_db, draw=ch.draw(**draw), noise_margin=2 * half + 200))
        res = trref.burst(p, ch.samples_int(), t0, half, length, pat, p.thr_reset, 128, 8, table)
        if not res["found"]:
            errors.append(9.0)
            continue
        errors.append(res["m0"] + res["phi"][0] / 65536 - start)
        tone = res["tone"][0]
        rules["weak" if tone["weak"] else "trace" if tone["strong"] else "det"] += 1
        y = np.concatenate([b.ravel() for b in res["out"]])[:4 * length].astype(float)
        levels.append(20 * np.log10(np.sqrt(np.mean(y * y)) / 128))
    return np.array(errors), rules, np.array(levels)


def eta_balance(p, seed):
    """the two quadratures of the tone in double precision, for eta = 1"""
    ch = tc.TrChannel(seed, "numerics eta", p.lanes, 120, linewidth=0)
    pat = tc.random_pattern(ch.rng, p.d)
    draw = ch.draw(dgd=0.0, dispersion=0.0, offset=0.0, skew=[0, 0], amp_db=[0, 0], phase_deg=[0, 0])
    out = []
    for frac in (0.0, 0.25):
        ch.wave[:] = 0
        ch.add_burst(tc.BurstSpec(start=200 + frac, length=7000, pattern=pat, draw=draw))
        n = np.arange(600, 14000)
        sign = (-1.0) ** n
        r = ch.wave
        s = sum(np.sum(sign * np.abs(r[q, n]) ** 2) for q in range(2))
        h = sum(np.sum(sign * np.real(r[q, n] * np.conj(r[q, n + 1]))) for q in range(2))
        out.append((s, h))
    return out[0][0] / out[1][1]


def main():
    parser = argparse.ArgumentParser(description="Bursa-TR numerics on the channel")
    parser.add_argument("--noise", type=int, default=2000, help="noise windows")
    parser.add_argument("--bursts", type=int, default=200, help="6 dB bursts per channel")
    parser.add_argument("--timing", type=int, default=30, help="bursts per timing point")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    p = trparams.build("prod")
    thr = p.thr_reset

    ratios = noise_windows(p, args.noise, args.seed, p.w_max)
    found = {hex(t): int((ratios >= t).sum()) for t in (0x1800, 0x1C00, 0x1E00, 0x2000)}
    print(f"noise, {args.noise} windows of 513 candidates, -12 to 0 dB: found at {found}, "
          f"median {np.median(ratios) / 65536:.4f}")

    for name, draw in (("random channel", {}), ("340 ps/nm at a quarter symbol", dict(dispersion=340.0, frac=0.25))):
        r, exact = burst_ratios(p, args.bursts, args.seed, p.w_max, 6.0, **draw)
        q = np.quantile(r, [0.001, 0.01, 0.5]) / 65536
        print(f"6 dB bursts, {name}: {int((r < thr).sum())} of {len(r)} under THR 0x{thr:04X}, "
              f"{exact} with the peak within half a symbol, |C|^2/E^2 quantiles 0.1% {q[0]:.3f}, "
              f"1% {q[1]:.3f}, 50% {q[2]:.3f}")

    print(f"tone quadratures S / Hm at eta = 1: {eta_balance(p, args.seed):.3f}")

    for snr, draw in ((16.0, dict(dgd=15e-12)), (6.0, dict(dgd=15e-12)), (12.0, {}), (12.0, dict(dgd=0.0))):
        errors, rules, levels = timing(p, args.timing, args.seed, snr, **draw)
        good = errors[np.abs(errors) < 0.5]
        print(f"timing {snr:.0f} dB {draw or 'random channel'}: {len(good)} of {len(errors)} exact, "
              f"error mean {good.mean():+.4f} std {good.std():.4f}, rules {rules}, output level "
              f"{levels.min():+.2f} to {levels.max():+.2f} dB")


if __name__ == "__main__":
    main()
