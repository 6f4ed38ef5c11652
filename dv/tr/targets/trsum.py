import argparse
import json
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent

DETECT_BURSTS = 1000
DETECT_EXACT = 999
NOISE_WINDOWS = 1000
NOISE_FOUND = 1
ACCURACY_BURSTS = 200
ACCURACY_SNRS = (8.0, 12.0, 16.0)
STD_RATIO = 0.10
MEAN_LIMIT = 0.02
DGD_POINTS = (0.0, 5.0, 10.0, 15.0)
ENDTOEND_BURSTS = 200
ENDTOEND_POINTS = ((12.0, 0.0), (16.0, 0.0), (12.0, 20.0), (16.0, 20.0))
LOSS_LIMIT_DB = 0.5


def listed_parts():
    names = []
    for line in (HERE / "long.txt").read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            names.append(line.split("|")[0].strip())
    return names


def load(folder, names):
    figures, problems = {}, []
    for name in names:
        path = folder / name / "figure.json"
        try:
            figure = json.loads(path.read_text())
            figure["case"]
        except (OSError, ValueError, KeyError) as error:
            problems.append(f"{name}: no figure ({error.__class__.__name__})")
            continue
        figures[name] = figure
        problems += [f"{name}: {miss}" for miss in figure.get("misses", [])]
    return figures, problems


def detection(figures):
    parts = [f for f in figures.values() if f["case"] == "detect"]
    total = {key: sum(f[key] for f in parts) for key in ("bursts", "found", "exact", "noise", "false")}
    misses = []
    if total["bursts"] != DETECT_BURSTS or total["noise"] != NOISE_WINDOWS:
        misses.append(f"detection: {total['bursts']} bursts and {total['noise']} noise windows, "
                      f"not {DETECT_BURSTS} and {NOISE_WINDOWS}")
    if total["exact"] < DETECT_EXACT:
        misses.append(f"detection: {total['exact']} exact, fewer than {DETECT_EXACT}")
    if total["false"] > NOISE_FOUND:
        misses.append(f"detection: {total['false']} noise windows found, more than {NOISE_FOUND}")
    print(f"detection, {len(parts)} parts: {total['bursts']} bursts at 6 dB, {total['found']} found, "
          f"{total['exact']} with the exact start symbol (target {DETECT_EXACT}); "
          f"{total['noise']} noise windows, {total['false']} found (target at most {NOISE_FOUND})")
    return misses


def exact(error):
    return error is not None and abs(error) < 0.5


def point(parts):
    """errors of the bursts that the RTL and the double model both time to the exact symbol"""
    rows = [r for f in parts for r in f["rows"]]
    both = [r for r in rows if exact(r["error"]) and exact(r["float_error"])]
    differ = sum(1 for r in rows if exact(r["error"]) != exact(r["float_error"]))
    rtl = np.array([r["error"] for r in both])
    ref = np.array([r["float_error"] for r in both])
    return rows, rtl, ref, differ


def accuracy(figures):
    parts = [f for f in figures.values() if f["case"] == "accuracy"]
    misses = []
    print("timing error against SNR, random channel (std and mean in symbols)")
    print("  SNR dB  bursts  timed  RTL std  model std  ratio  RTL mean  model mean")
    for snr in ACCURACY_SNRS:
        rows, rtl, ref, differ = point([f for f in parts if f["snr_db"] == snr and f["dgd_ps"] is None])
        if not len(rtl):
            misses.append(f"accuracy {snr:g} dB: no bursts")
            continue
        ratio = rtl.std() / ref.std()
        print(f"  {snr:6g}  {len(rows):6d}  {len(rtl):5d}  {rtl.std():7.4f}  {ref.std():9.4f}  "
              f"{ratio:5.3f}  {rtl.mean():+8.4f}  {ref.mean():+10.4f}")
        if len(rows) != ACCURACY_BURSTS:
            misses.append(f"accuracy {snr:g} dB: {len(rows)} bursts, {ACCURACY_BURSTS} needed")
        if differ:
            misses.append(f"accuracy {snr:g} dB: {differ} bursts timed to the exact symbol by only one "
                          f"of the RTL and the model")
        if abs(ratio - 1) > STD_RATIO:
            misses.append(f"accuracy {snr:g} dB: RTL std {ratio:.3f} times the model's")
        if abs(rtl.mean()) > MEAN_LIMIT:
            misses.append(f"accuracy {snr:g} dB: RTL mean error {rtl.mean():+.4f} symbol")
    print("timing error against DGD at 12 dB (report)")
    print("  DGD ps  bursts  timed  RTL std  model std  RTL mean")
    for dgd in DGD_POINTS:
        rows, rtl, ref, _ = point([f for f in parts if f["dgd_ps"] == dgd])
        if not len(rtl):
            misses.append(f"DGD {dgd:g} ps: no bursts")
            continue
        print(f"  {dgd:6g}  {len(rows):6d}  {len(rtl):5d}  {rtl.std():7.4f}  {ref.std():9.4f}  "
              f"{rtl.mean():+8.4f}")
    return misses


def endtoend(figures):
    parts = [f for f in figures.values() if f["case"] == "endtoend"]
    misses = []
    print("end to end, the equalizer's double model at T = 256, M = 16 (output SNR in dB)")
    print("  SNR dB  ppm  bursts  exact  ideal   RTL     loss    per burst")
    for snr, ppm in ENDTOEND_POINTS:
        rows = [r for f in parts if f["snr_db"] == snr and f["ppm"] == ppm for r in f["rows"]]
        name = f"end to end {snr:g} dB, {ppm:g} ppm"
        if not rows:
            misses.append(f"{name}: no bursts")
            continue
        ideal = np.array([r["ideal_db"] for r in rows])
        rtl = np.array([r["rtl_db"] for r in rows])
        loss = ideal - rtl
        timed = sum(1 for r in rows if exact(r["error"]))
        print(f"  {snr:6g}  {ppm:3g}  {len(rows):6d}  {timed:5d}  {ideal.mean():6.3f}  "
              f"{rtl.mean():6.3f}  {loss.mean():+6.3f}  {loss.min():+.3f} to {loss.max():+.3f}")
        if len(rows) != ENDTOEND_BURSTS:
            misses.append(f"{name}: {len(rows)} bursts, {ENDTOEND_BURSTS} needed")
        if abs(loss.mean()) > LOSS_LIMIT_DB:
            misses.append(f"{name}: mean loss {loss.mean():+.3f} dB against ideal timing "
                          f"(limit {LOSS_LIMIT_DB})")
    return misses


def main():
    parser = argparse.ArgumentParser(description="sums the seeded parts of make tr-targets")
    parser.add_argument("folder", type=Path, help="the run's folder of dv/tr/targets tests")
    args = parser.parse_args()
    figures, problems = load(args.folder, listed_parts())
    misses = problems + detection(figures) + accuracy(figures) + endtoend(figures)
    for miss in misses:
        print(f"MISS {miss}")
    print("tr-targets: " + ("all targets met" if not misses else f"{len(misses)} misses"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
