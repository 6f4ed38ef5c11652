"""Elimination results, cross-correlations, energies, thresholds and expected taps for the
bcr_eq_taps testbench.

The elimination result fed to the unit and the expected taps, fit and quality come from
eqref.eliminate and eqref.taps of the Bursa-EQ reference model. The file holds
whitespace-separated hexadecimal words, each the low 64 bits of a signed value.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv/eq/model"))

import eqref  # noqa: E402
from eqparams import EqParams  # noqa: E402

MASK64 = (1 << 64) - 1
LAMBDA_MAX = (1 << 20) - 1
THR_MAX = (1 << 16) - 1
# full ranges of E_t and P in the build, set from its parameters
ET_MAX = 0
P_MAX = 0
SYM_MAX = 511
SYM_MIN = -512


class Case:
    def __init__(self, rlist, lam, plist, et, thr, label):
        self.rlist, self.lam, self.plist = rlist, lam, plist
        self.et, self.thr, self.label = int(et), int(thr), label


def training(rng, t, k, amp=None, noise=None):
    """Training target and the received samples of it through a random 4x4 real channel."""
    d = rng.choice([-1, 1], size=(4, t)).astype(np.int64)
    w = int(rng.integers(-(1 << 27), 1 << 27))
    amp = int(rng.integers(16, 256)) if amp is None else amp
    tgt = eqref.target(d, w, amp, t)
    taps = 3
    mix = rng.normal(size=(taps, 4, 4)) * np.array([1.0, 0.3, 0.1])[:, None, None]
    mix[0] += 2.0 * np.eye(4)
    padded = np.zeros((4, t + taps - 1))
    padded[:, taps - 1:] = tgt
    x = np.zeros((4, t))
    for lag in range(taps):
        x += mix[lag] @ padded[:, taps - 1 - lag:taps - 1 - lag + t]
    noise = float(rng.uniform(0.0, 0.3)) if noise is None else noise
    x += noise * np.abs(x).max() * rng.normal(size=x.shape)
    x *= float(rng.uniform(64, SYM_MAX)) / max(1e-9, np.abs(x).max())
    x = np.clip(np.round(x), SYM_MIN, SYM_MAX).astype(np.int64)
    return x, tgt


def trained_case(rng, params, label="trained", **kwargs):
    k = params.ntaps
    t = 64 * int(rng.integers(1, params.t_max // 64 + 1))
    x, tgt = training(rng, t, k, **kwargs)
    lam = int(2 ** rng.uniform(4, 16))
    thr = int(rng.integers(0, THR_MAX + 1))
    return Case(eqref.r_corrs(x, t, k), lam, eqref.p_corrs(x, tgt, t, k), eqref.energy(tgt),
                thr, f"{label} t={t}")


def random_p(rng, params, scale):
    return [int(v) for v in rng.integers(-scale, scale + 1, size=params.p_corrs)]


def f_value(case, k):
    gj = eqref.eliminate(case.rlist, case.lam, k)
    wmat = eqref.tap_matrix(gj, case.plist, k)
    pmat = eqref.p_matrix(case.plist, k)
    return sum(wmat[i][c] * pmat[i][c] for i in range(4 * k) for c in range(4))


def edge_cases(rng, params):
    k = params.ntaps
    cases = []

    # energy zero, residual below zero, quality at its top
    base = trained_case(rng, params)
    cases.append(Case(base.rlist, base.lam, base.plist, 0, base.thr, "energy zero"))
    cases.append(Case(base.rlist, base.lam, base.plist, 1, THR_MAX, "residual below zero"))
    cases.append(Case(base.rlist, base.lam, base.plist, ET_MAX, 0, "energy at the top"))
    cases.append(Case(base.rlist, base.lam, [-v for v in base.plist], base.et, THR_MAX,
                      "negated target"))

    # threshold edges: with THR = 2^16 - 2^m and E_t = F 2^(7-m), E_r 2^16 = THR E_t 2^9, and
    # the quality 2^16 - 2^m ends the division with an exact digit of 3 or 2
    found = 0
    for _ in range(40):
        small = trained_case(rng, params, amp=int(rng.integers(1, 24)))
        f = f_value(small, k)
        if f <= 0:
            continue
        for m in (7, 6, 5, 4, 3):
            et = f << (7 - m)
            if et > ET_MAX:
                continue
            thr = (1 << 16) - (1 << m)
            for delta in (-1, 0, 1):
                cases.append(Case(small.rlist, small.lam, small.plist, et, thr + delta,
                                  f"threshold edge m={m} {delta:+d}"))
            found += 1
        if found >= 2:
            break
    if not found:
        sys.exit("no threshold edge case found")

    # failed pivots: zero and singular R
    zero = [0] * params.r_corrs
    cases.append(Case(zero, 0, base.plist, base.et, base.thr, "zero R, no load"))
    cases.append(Case(zero, 4096, base.plist, base.et, THR_MAX, "zero R, load"))
    x, tgt = training(rng, 256, k)
    x[1] = x[0]
    cases.append(Case(eqref.r_corrs(x, 256, k), 0, eqref.p_corrs(x, tgt, 256, k),
                      eqref.energy(tgt), THR_MAX, "repeated tributary"))

    # saturated taps: small R, large P
    x = rng.choice([-1, 0, 1], size=(4, 64)).astype(np.int64)
    cases.append(Case(eqref.r_corrs(x, 64, k), 0, random_p(rng, params, P_MAX),
                      int(rng.integers(1, ET_MAX)), THR_MAX, "saturated taps"))
    cases.append(Case(eqref.r_corrs(x, 64, k), 1, random_p(rng, params, 1 << 12),
                      int(rng.integers(1, 1 << 12)), 1 << 15, "large taps"))

    # full scale P and energy at T_MAX
    t = params.t_max
    x = np.full((4, t), SYM_MIN, dtype=np.int64)
    cases.append(Case(eqref.r_corrs(x, t, k), LAMBDA_MAX, random_p(rng, params, P_MAX), ET_MAX,
                      THR_MAX, "full scale"))
    x = rng.choice([SYM_MIN, SYM_MAX], size=(4, t)).astype(np.int64)
    cases.append(Case(eqref.r_corrs(x, t, k), 0, random_p(rng, params, P_MAX), ET_MAX,
                      1, "full scale random signs"))
    x, tgt = training(rng, t, k, amp=255, noise=0.0)
    cases.append(Case(eqref.r_corrs(x, t, k), 0, eqref.p_corrs(x, tgt, t, k), eqref.energy(tgt),
                      0x8000, "clean training at T_MAX"))
    return cases


def random_case(rng, params):
    if rng.random() < 0.7:
        return trained_case(rng, params)
    case = trained_case(rng, params)
    scale = int(2 ** rng.uniform(4, 29))
    return Case(case.rlist, case.lam, random_p(rng, params, scale),
                int(rng.integers(0, ET_MAX + 1)) >> int(rng.integers(0, 31)),
                int(rng.integers(0, THR_MAX + 1)), "random P")


def words(values):
    return " ".join(f"{int(value) & MASK64:x}" for value in values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("random", "edges", "mixed"))
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=20)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--t-max", type=int, default=512)
    args = parser.parse_args()
    params = EqParams(ntaps=args.ntaps, t_max=args.t_max)
    global ET_MAX, P_MAX
    ET_MAX = (1 << params.et_w) - 1
    P_MAX = (1 << (params.p_w - 1)) - 1
    k = args.ntaps
    rng = np.random.default_rng(args.seed)

    cases = []
    if args.mode in ("edges", "mixed"):
        cases += edge_cases(rng, params)
    if args.mode in ("random", "mixed"):
        cases += [random_case(rng, params) for _ in range(args.cases)]
    if args.mode == "mixed":
        cases = [cases[i] for i in rng.permutation(len(cases))]

    lines = [f"{len(cases):x}"]
    fits = 0
    for case in cases:
        gj = eqref.eliminate(case.rlist, case.lam, k)
        flat, fit_ok, quality = eqref.taps(gj, case.plist, case.et, case.thr, k)
        fits += fit_ok
        lines.append(words([gj["sh0"]] + [int(ok) for ok in gj["pivot_ok"]] + gj["nb"] + gj["q"]))
        lines.append(words(value for row in gj["x"] for value in row))
        lines.append(words(list(case.plist) + [case.et, case.thr]))
        lines.append(words(list(flat) + [int(fit_ok), quality]))
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(cases)} cases, {fits} fits pass, to {args.out}")


if __name__ == "__main__":
    main()
