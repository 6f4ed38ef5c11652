#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from results import load_meta, read_records  # noqa: E402

STD_TOLERANCE = 0.10
MEAN_LIMIT_HZ = 0.5e6
MEAN_POINTS = (10.0, 12.0)
GROSS_HZ = 100e6


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    data, params = load_meta(args.out, "accuracy.json")
    meta, rows = data["meta"], data["bursts"]
    records = read_records(args.out, params)
    if len(records) != len(rows):
        print(f"FAIL {len(records)} records in out.txt for {len(rows)} bursts")
        return 1
    failures = 0
    for row, record in zip(rows, records):
        if record["seq"] != row["seq"]:
            print(f"FAIL record seq {record['seq']} where burst seq {row['seq']} was expected")
            return 1
        if record["reason"] in (2, 3):
            print(f"FAIL burst seq {row['seq']} was not estimated (reason {record['reason']})")
            failures += 1
    baud = meta["baud"]
    print(f"N={meta['n']} M={meta['m']} linewidth {meta['linewidth_hz'] / 1e3:.0f} kHz, "
          f"{len(rows) // len(meta['snr_points'])} bursts per point, errors in MHz")
    notes = []
    print(f"{'SNR dB':>6} {'RTL std':>8} {'float std':>9} {'ratio':>6} {'RTL mean':>9} {'model std':>9} "
          f"{'MCRB std':>9} {'RTL/MCRB':>8}  result")
    for snr, bound in zip(meta["snr_points"], meta["mcrb_hz"]):
        picked = [(row, rec) for row, rec in zip(rows, records) if row["snr_db"] == snr]
        truth = np.array([row["offset_hz"] for row, _ in picked])
        rtl = np.array([rec["est"] for _, rec in picked]) / 2 ** 32 * baud - truth
        flt = np.array([row["float_hz"] for row, _ in picked]) - truth
        model = np.array([row["model_est"] for row, _ in picked]) / 2 ** 32 * baud - truth
        ratio = rtl.std() / flt.std()
        ok = abs(ratio - 1) <= STD_TOLERANCE
        if snr in MEAN_POINTS:
            ok = ok and abs(rtl.mean()) <= MEAN_LIMIT_HZ
        failures += 0 if ok else 1
        unreliable = sum(1 for _, rec in picked if rec["fallback"])
        gross = (int(np.sum(np.abs(rtl) > GROSS_HZ)), int(np.sum(np.abs(flt) > GROSS_HZ)))
        if unreliable or any(gross):
            notes.append(f"{snr:g} dB: {unreliable} bursts failed the quality test; errors over "
                         f"{GROSS_HZ / 1e6:.0f} MHz: {gross[0]} RTL, {gross[1]} float")
        print(f"{snr:6.1f} {rtl.std() / 1e6:8.3f} {flt.std() / 1e6:9.3f} {ratio:6.3f} {rtl.mean() / 1e6:9.3f} "
              f"{model.std() / 1e6:9.3f} {bound / 1e6:9.3f} {rtl.std() / bound:8.2f}  {'pass' if ok else 'FAIL'}")
    for note in notes:
        print(note)
    print(f"std within {STD_TOLERANCE:.0%} of the float model at every point, mean within "
          f"{MEAN_LIMIT_HZ / 1e6:.1f} MHz at {', '.join(f'{s:g}' for s in MEAN_POINTS)} dB")
    print("PASS accuracy" if not failures else f"FAIL accuracy ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
