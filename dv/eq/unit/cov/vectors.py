#!/usr/bin/env python3
"""Training beats, reference, step and the reference model's correlations for the bcr_eq_cov testbench."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, "dv/eq/model")

import eqref  # noqa: E402
from eqparams import EqParams  # noqa: E402

MASK32 = (1 << 32) - 1


def pick_t(rng, p, choice):
    legal = list(range(p.t_min, p.t_max + 1, p.t_step))
    if choice == "rand":
        return int(rng.choice(legal))
    if choice == "min":
        return p.t_min
    if choice == "max":
        return p.t_max
    return int(choice)


def pick_m(rng, p, choice):
    if choice == "rand":
        return int(rng.integers(1, p.m_max + 1))
    if choice == "max":
        return p.m_max
    return int(choice)


def pick_amp(rng, choice):
    if choice == "rand":
        return int(rng.integers(0, 256))
    if choice == "ends":
        return int(rng.choice([1, 255]))
    return int(choice)


def pick_w(rng, choice):
    if choice == "rand":
        return int(rng.integers(0, 1 << 32))
    if choice == "small":
        return int(rng.integers(-40, 41)) & MASK32
    if choice == "half":
        # either side of +-2^31, where k w wraps fastest
        return int((1 << 31) + rng.integers(-40, 41)) & MASK32
    if choice == "mix":
        return pick_w(rng, str(rng.choice(["rand", "small", "half"])))
    return int(choice, 0) & MASK32


def pick_data(rng, choice, t):
    if choice == "mix":
        choice = str(rng.choice(["rand", "full", "zero", "min", "signs"]))
    if choice == "rand":
        return rng.integers(-512, 512, size=(4, t), dtype=np.int64)
    if choice == "full":
        return rng.choice(np.array([-512, 511], dtype=np.int64), size=(4, t))
    if choice == "zero":
        return np.zeros((4, t), dtype=np.int64)
    if choice == "min":
        return np.full((4, t), -512, dtype=np.int64)
    if choice == "signs":
        return None
    raise ValueError(choice)


def pick_ref(rng, choice, t):
    if choice == "ones":
        return np.full(t, 15, dtype=np.int64)
    if choice == "zeros":
        return np.zeros(t, dtype=np.int64)
    return rng.integers(0, 16, size=t, dtype=np.int64)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=20)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--t", default="rand")
    parser.add_argument("--m", default="rand")
    parser.add_argument("--amp", default="rand")
    parser.add_argument("--w", default="rand")
    parser.add_argument("--data", default="rand")
    parser.add_argument("--ref", default="rand")
    parser.add_argument("--w-time", default="rand", choices=["rand", "early", "bound", "rf_end"])
    parser.add_argument("--gap", default="rand", choices=["rand", "none"])
    args = parser.parse_args()

    p = EqParams(lanes=args.lanes, ntaps=args.ntaps)
    rng = np.random.default_rng(args.seed)
    lines = [f"{p.lanes} {p.ntaps} {p.r_corrs} {p.p_corrs} {args.jobs}"]

    for job in range(args.jobs):
        t = pick_t(rng, p, args.t)
        m = pick_m(rng, p, args.m)
        amp = pick_amp(rng, args.amp)
        w = pick_w(rng, args.w)
        ref = pick_ref(rng, args.ref, t)
        d = eqref.ref_to_d(ref)
        x = pick_data(rng, args.data, t)
        tgt = eqref.target(d, w, amp, t)
        if x is None:
            # full scale with the sign of the target, the largest P and E_t terms
            x = np.where(tgt >= 0, 511, -512).astype(np.int64)

        tb = t // p.lanes
        passes = (m + 1) // 2
        rf_end = tb * max(p.r_sweeps, passes)
        w_bound = p.foe_cycles(t, m)
        w_time = args.w_time
        if w_time == "rand":
            w_time = str(rng.choice(["early", "bound", "rf_end", "any"]))
        if w_time == "early":
            w_at = int(rng.integers(1, max(2, rf_end - 1)))
        elif w_time == "bound":
            w_at = w_bound
        elif w_time == "rf_end":
            w_at = min(w_bound, rf_end + int(rng.integers(-1, 2)))
        else:
            w_at = int(rng.integers(1, w_bound + 1))
        gap = 0 if args.gap == "none" else int(rng.integers(0, 12))
        slot = int(rng.integers(0, 2))
        seq = job % 256

        r = eqref.r_corrs(x, t, p.ntaps)
        pc = eqref.p_corrs(x, tgt, t, p.ntaps)
        et = eqref.energy(tgt)
        assert len(r) == p.r_corrs and len(pc) == p.p_corrs

        lines.append(f"{t} {m} {amp} {slot} {seq} {w:08x} {w_at} {gap}")
        for beat in range(tb):
            lo = beat * p.lanes
            lines.append(" ".join(str(int(v)) for lane in range(lo, lo + p.lanes) for v in x[:, lane]))
            lines.append(" ".join(str(int(v)) for v in ref[lo:lo + p.lanes]))
        lines.append(" ".join(str(v) for v in r))
        lines.append(" ".join(str(v) for v in pc))
        lines.append(str(et))

    args.build.mkdir(parents=True, exist_ok=True)
    (args.build / "cov_vectors.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
