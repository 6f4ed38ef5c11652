#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import eqfloat  # noqa: E402
import mmse  # noqa: E402
from channel import BAUD, Channel, training_nibbles  # noqa: E402

SNR_GAP_DB = 1.0
OFFSET_ERROR_HZ = 1e6


def main():
    parser = argparse.ArgumentParser(description="Double-precision model against the MMSE bound.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=20)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--t", type=int, default=512)
    parser.add_argument("--m", type=int, default=16)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--payload", type=int, default=2048)
    parser.add_argument("--linewidth", type=float, default=100e3)
    args = parser.parse_args()

    channel = Channel(args.seed, "selfcheck_float", linewidth=args.linewidth)
    amp = 128
    gaps = []
    errors = []
    for burst in range(args.bursts):
        # A mild channel has DGD and dispersion cut to a few percent of their range. The front
        # end and the Jones matrix are drawn in full. The offset estimate takes self-noise from
        # the intersymbol interference, about 1.2 MHz rms at 100 ps/nm.
        draw = channel.draw(dgd=channel.rng.uniform(0, 2e-12),
                            dispersion=channel.rng.uniform(0, 20.0))
        nibbles = training_nibbles(channel.rng, args.t)
        x, truth = channel.burst(nibbles, args.payload, snr_db=args.snr, draw=draw)
        first, last = args.t, args.t + args.payload

        fit = eqfloat.solve(x, nibbles, args.t, args.m, args.ntaps, amp=amp)
        y_float = eqfloat.fir(x, fit["taps"], args.ntaps)
        snr_float = mmse.output_snr(y_float, truth["symbols"], truth["theta"], amp, first, last)

        known = mmse.taps(draw.response(), truth["sigma"], args.ntaps, amp=amp)
        y_mmse = eqfloat.fir(x, known, args.ntaps)
        snr_mmse = mmse.output_snr(y_mmse, truth["symbols"], truth["theta"], amp, first, last)

        # the truth is the carrier over the training, the offset plus the drift of the laser phase
        slope = np.polyfit(np.arange(args.t), truth["theta"][:args.t], 1)[0] / (2 * np.pi)
        offset_error = abs(fit["step"] - slope) * BAUD
        gap = snr_mmse - snr_float
        gaps.append(gap)
        errors.append(offset_error)
        print(f"burst {burst}: offset {draw.offset / 1e9:+.3f} GHz error {offset_error / 1e3:.0f} kHz, "
              f"SNR double {snr_float:.2f} dB MMSE {snr_mmse:.2f} dB gap {gap:+.2f} dB")

    # the gap holds for every burst, the offset error as an rms over the bursts
    worst_gap = max(gaps)
    rms = float(np.sqrt(np.mean(np.square(errors))))
    print(f"worst gap {worst_gap:+.2f} dB (limit {SNR_GAP_DB}), offset error rms {rms / 1e3:.0f} kHz "
          f"max {max(errors) / 1e3:.0f} kHz (limit {OFFSET_ERROR_HZ / 1e3:.0f} kHz rms)")
    if worst_gap > SNR_GAP_DB or rms > OFFSET_ERROR_HZ:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
