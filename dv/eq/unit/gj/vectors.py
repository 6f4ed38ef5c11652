"""Correlation sets, loads and expected elimination results for the bcr_eq_gj testbench.

Expected values come from eqref.eliminate of the Bursa-EQ reference model. The file
holds whitespace-separated hexadecimal words, each the low 64 bits of a signed value.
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
SYM_MAX = 511
SYM_MIN = -512


def received(rng, t, amp, noise=0.1, taps=3):
    """Random QPSK on four tributaries through a random 4x4 real channel with memory."""
    sym = rng.choice([-1.0, 1.0], size=(4, t + taps))
    mix = rng.normal(size=(taps, 4, 4)) * np.array([1.0, 0.3, 0.1][:taps])[:, None, None]
    out = np.zeros((4, t))
    for lag in range(taps):
        out += mix[lag] @ sym[:, taps - lag:taps - lag + t]
    out += noise * rng.normal(size=out.shape)
    out *= amp / max(1e-9, np.abs(out).max())
    return np.clip(np.round(out), SYM_MIN, SYM_MAX).astype(np.int64)


def random_lambda(rng):
    return int(min(LAMBDA_MAX, 2 ** rng.uniform(0, 20.0))) if rng.random() < 0.8 else 0


def random_case(rng, params):
    t = 64 * int(rng.integers(1, params.t_max // 64 + 1))
    amp = float(2 ** rng.uniform(2, 9)) - 1
    x = received(rng, t, amp, noise=float(rng.uniform(0.01, 1.0)))
    return eqref.r_corrs(x, t, params.ntaps), random_lambda(rng), f"random t={t}"


def edge_cases(rng, params):
    k, t_max = params.ntaps, params.t_max
    zero = [0] * params.r_corrs
    cases = [(zero, 0, "zero, no load"), (zero, 4096, "zero, load"),
             (zero, LAMBDA_MAX, "zero, full load"), (zero, 1, "zero, unit load")]

    # full scale: constant and random signs at T_MAX
    x = np.full((4, t_max), SYM_MIN, dtype=np.int64)
    cases.append((eqref.r_corrs(x, t_max, k), 0, "full scale constant"))
    cases.append((eqref.r_corrs(x, t_max, k), LAMBDA_MAX, "full scale constant, load"))
    x = rng.choice([SYM_MIN, SYM_MAX], size=(4, t_max)).astype(np.int64)
    cases.append((eqref.r_corrs(x, t_max, k), 0, "full scale random signs"))
    cases.append((eqref.r_corrs(x, t_max, k), LAMBDA_MAX, "full scale random signs, load"))

    # near singular: a repeated, a negated and a silent tributary
    x = received(rng, t_max, 300.0)
    x[1] = x[0]
    cases.append((eqref.r_corrs(x, t_max, k), 0, "repeated tributary"))
    cases.append((eqref.r_corrs(x, t_max, k), 1, "repeated tributary, unit load"))
    x = received(rng, 128, 200.0)
    x[3] = -x[2]
    cases.append((eqref.r_corrs(x, 128, k), 0, "negated tributary"))
    x = received(rng, 256, 100.0)
    x[2] = 0
    cases.append((eqref.r_corrs(x, 256, k), 0, "silent tributary"))
    cases.append((eqref.r_corrs(x, 256, k), 64, "silent tributary, load"))
    x = received(rng, 64, 400.0, noise=0.0, taps=1)
    cases.append((eqref.r_corrs(x, 64, k), 0, "no memory, no noise"))

    # diagonal
    for scale in (1, 1 << 10, 1 << 20, 1 << 27):
        rlist = [0] * params.r_corrs
        for a in range(4):
            rlist[eqref.r_index(a, a, 0)] = int(rng.integers(1, scale + 1))
        cases.append((rlist, int(rng.integers(0, 16)), f"diagonal up to {scale}"))
    rlist = [0] * params.r_corrs
    for a in range(4):
        rlist[eqref.r_index(a, a, 0)] = (1 << 27) - a
    cases.append((rlist, LAMBDA_MAX, "diagonal at the top"))

    # small samples
    x = rng.choice([-1, 0, 1], size=(4, 64)).astype(np.int64)
    cases.append((eqref.r_corrs(x, 64, k), 0, "samples of one"))
    x = np.zeros((4, 64), dtype=np.int64)
    x[0, 10] = 1
    cases.append((eqref.r_corrs(x, 64, k), 0, "one sample"))
    cases.append((eqref.r_corrs(x, 64, k), 3, "one sample, load"))
    return cases


def words(values):
    return " ".join(f"{int(value) & MASK64:x}" for value in values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("random", "edges", "mixed"))
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=12)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--t-max", type=int, default=512)
    args = parser.parse_args()
    params = EqParams(ntaps=args.ntaps, t_max=args.t_max)
    rng = np.random.default_rng(args.seed)

    cases = []
    if args.mode in ("edges", "mixed"):
        cases += edge_cases(rng, params)
    if args.mode in ("random", "mixed"):
        cases += [random_case(rng, params) for _ in range(args.cases)]
    if args.mode == "mixed":
        order = rng.permutation(len(cases))
        cases = [cases[i] for i in order]

    lines = [f"{len(cases):x}"]
    failed = 0
    for rlist, lam, _ in cases:
        gj = eqref.eliminate(rlist, lam, args.ntaps)
        failed += not all(gj["pivot_ok"])
        lines.append(words([lam] + list(rlist)))
        lines.append(words([gj["sh0"]] + [int(ok) for ok in gj["pivot_ok"]] + gj["nb"] + gj["q"]))
        lines.append(words(value for row in gj["x"] for value in row))
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(cases)} cases, {failed} with a failed pivot, to {args.out}")


if __name__ == "__main__":
    main()
