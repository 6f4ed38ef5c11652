#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import floatmodel  # noqa: E402
import refmodel  # noqa: E402
from channel import Channel  # noqa: E402
from params import Params  # noqa: E402

SNR_DB = 10.0
BURSTS = 300
LAGS = [1, 2, 4, 8, 16, 32, 64]
WINDOWS = [256, 512, 1024]
FIXED_N = 512
FIXED_M = 16


def errors(p, channel, n, m, count):
    freqs = channel.rng.uniform(-3e9, 3e9, count)
    windows = []
    for freq in freqs:
        (xi, xq), (yi, yq) = channel.burst_int(n, SNR_DB, freq)
        windows.append((xi, xq, yi, yq))
    results = refmodel.estimate_windows(p, windows, [m] * count, [p.thr_reset] * count)
    fixed = np.array([r["est"] for r in results], dtype=float) / 2 ** 32 * p.baud - freqs
    data = np.array(windows)
    flt, _ = floatmodel.estimate(data[:, 0] + 1j * data[:, 1], data[:, 2] + 1j * data[:, 3], m)
    return fixed, flt * p.baud - freqs


def header(name):
    return f"{name:>6} {'fixed':>9} {'float':>9} {'ratio':>6} {'MCRB':>9} {'float/MCRB':>9}"


def row(label, fixed, flt, bound):
    return (f"{label:>6} {fixed.std() / 1e6:9.3f} {flt.std() / 1e6:9.3f} {fixed.std() / flt.std():6.3f} "
            f"{bound / 1e6:9.3f} {flt.std() / bound:9.2f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--bursts", type=int, default=BURSTS)
    args = parser.parse_args()
    p = Params(lanes=64, n_max=max(WINDOWS), m_max=max(LAGS))
    channel = Channel(5, "trends")
    lines = [f"Offset error standard deviation in MHz at {SNR_DB:g} dB, {args.bursts} bursts per point, "
             f"offsets within +-3 GHz, 100 kHz linewidth, X and Y together",
             "", f"Against the number of lags M at N={FIXED_N}", header("M")]
    bound = floatmodel.mcrb_std(SNR_DB, FIXED_N, p.baud)
    for m in LAGS:
        fixed, flt = errors(p, channel, FIXED_N, m, args.bursts)
        lines.append(row(str(m), fixed, flt, bound))

    lines += ["", f"Against the window N at M={FIXED_M}", header("N")]
    stds = {}
    for n in WINDOWS:
        fixed, flt = errors(p, channel, n, FIXED_M, args.bursts)
        stds[n] = (fixed.std(), flt.std())
        lines.append(row(str(n), fixed, flt, floatmodel.mcrb_std(SNR_DB, n, p.baud)))
    low, high = WINDOWS[0], WINDOWS[-1]
    lines.append(f"four times the samples ({low} to {high}): std falls by {stds[low][0] / stds[high][0]:.2f} "
                 f"(fixed) and {stds[low][1] / stds[high][1]:.2f} (float); the bound falls by 8")
    text = "\n".join(lines)
    print(text)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "trends.txt"), "w") as handle:
        handle.write(text + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
