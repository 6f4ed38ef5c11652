"""Jobs and expected steps for the bcr_eq_foe testbench.

Expected values come from the Bursa-EQ reference model (eqref.foe_sums and
eqref.foe_step). The file holds, for every job, its start cycle, T, M, the
training symbols with their reference bits, and C(0), the lag sums and w.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "eq" / "model"))

import eqref  # noqa: E402
from eqparams import EqParams  # noqa: E402

SYM_MAX = 511
SYM_MIN = -512
FIRST_JOB = 12


def nibbles_of(d):
    bits = (1 - d) // 2
    return bits[0] | (bits[1] << 1) | (bits[2] << 2) | (bits[3] << 3)


def quantize(values):
    return np.clip(np.rint(values), SYM_MIN, SYM_MAX).astype(np.int64)


def channel(rng, d, offset, amp, noise):
    count = d.shape[1]
    k = np.arange(count)
    sent = np.stack([d[0] + 1j * d[1], d[2] + 1j * d[3]])
    mix = np.eye(2) + 0.15 * (rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2)))
    turn = np.exp(2j * np.pi * (offset * k + rng.random()))
    received = amp * (mix @ sent) * turn
    received = received + noise * (rng.standard_normal((2, count)) +
                                    1j * rng.standard_normal((2, count)))
    return np.stack([quantize(received[0].real), quantize(received[0].imag),
                     quantize(received[1].real), quantize(received[1].imag)])


def random_d(rng, t):
    return 1 - 2 * rng.integers(0, 2, size=(4, t))


def job(rng, t, m, offset=None, amp=None, noise=None, x=None, d=None):
    if d is None:
        d = random_d(rng, t)
    if x is None:
        offset = rng.uniform(-0.45, 0.45) if offset is None else offset
        amp = rng.uniform(40, 300) if amp is None else amp
        noise = rng.uniform(0, 40) if noise is None else noise
        x = channel(rng, d, offset, amp, noise)
    return {"t": t, "m": m, "x": x, "d": d}


def random_jobs(rng, params, count, t_fixed=None):
    jobs = []
    for _ in range(count):
        t = t_fixed or int(rng.integers(1, params.t_max // 64 + 1)) * 64
        m = int(rng.integers(1, params.m_max + 1))
        jobs.append(job(rng, t, m))
    return jobs


def edge_jobs(rng, params):
    t_max = params.t_max
    m_max = params.m_max
    odd = [m for m in (3, 5, m_max - 1, m_max) if m <= m_max and m % 2 == 1]
    jobs = []

    # no signal, and every input at the negative full scale
    for t, m in ((t_max, m_max), (64, 1)):
        jobs.append(job(rng, t, m, x=np.zeros((4, t), dtype=np.int64)))
    jobs.append(job(rng, t_max, m_max, x=np.full((4, t_max), SYM_MIN, dtype=np.int64)))

    # full scale following the reference, the largest lag sums
    d = random_d(rng, t_max)
    jobs.append(job(rng, t_max, m_max, d=d, x=np.where(d > 0, SYM_MIN, SYM_MAX)))
    d = random_d(rng, t_max)
    jobs.append(job(rng, t_max, m_max, d=d, x=np.where(d > 0, SYM_MAX, SYM_MIN)))

    # offsets near half the baud rate, where lag 1 wraps
    for offset in (0.49, -0.49, 0.499, -0.499, 0.4999):
        for t, m in ((t_max, m_max), (64, m_max), (t_max, 1)):
            jobs.append(job(rng, t, m, offset=offset, amp=250, noise=5))

    # lag counts and training lengths at their ends
    for m in sorted({1, 2, *odd, m_max}):
        for t in sorted({64, t_max}):
            jobs.append(job(rng, t, m))

    # noise alone, and a noise-free tone
    jobs.append(job(rng, t_max, m_max, x=rng.integers(SYM_MIN, SYM_MAX + 1, size=(4, t_max))))
    jobs.append(job(rng, t_max, m_max, offset=0.01, amp=400, noise=0))
    jobs.append(job(rng, 64, 2, offset=-0.2, amp=1, noise=0))
    return jobs


def schedule(params, jobs, rng, gap_max, first):
    start = first
    for entry in jobs:
        entry["start"] = start
        start += params.acq_cycles(entry["t"], entry["m"]) + int(rng.integers(0, gap_max + 1))


def write(path, params, jobs):
    lines = [f"{params.lanes} {params.t_max} {params.m_max} {len(jobs)}"]
    for entry in jobs:
        t, m = entry["t"], entry["m"]
        c0, sums = eqref.foe_sums(entry["x"], entry["d"], t, m)
        w = eqref.foe_step(c0, sums, m)
        lines.append(f"{entry['start']} {t} {m} {c0} {w}")
        lines.append(" ".join(f"{re} {im}" for re, im in sums))
        refs = nibbles_of(entry["d"])
        x = entry["x"]
        for k in range(t):
            lines.append(f"{x[0, k]} {x[1, k]} {x[2, k]} {x[3, k]} {refs[k]}")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["random", "tmax", "edges", "b2b"])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--m-max", type=int, default=16)
    parser.add_argument("--t-max", type=int, default=512)
    parser.add_argument("--first", type=int, default=FIRST_JOB, help="cycle of the first job")
    args = parser.parse_args()

    params = EqParams(lanes=args.lanes, t_max=args.t_max, m_max=args.m_max)
    rng = np.random.default_rng(args.seed)
    if args.kind == "edges":
        jobs = edge_jobs(rng, params)
    elif args.kind == "tmax":
        jobs = random_jobs(rng, params, args.jobs, params.t_max)
    else:
        jobs = random_jobs(rng, params, args.jobs)
    schedule(params, jobs, rng, 0 if args.kind == "b2b" else 6, args.first)
    write(args.out, params, jobs)


if __name__ == "__main__":
    main()
