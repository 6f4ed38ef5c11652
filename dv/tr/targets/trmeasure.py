import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import trparams  # noqa: E402
import treq  # noqa: E402

LATENCY_LIMIT = 64
LEVEL_LIMIT_DB = 0.5
LOSS_LIMIT_DB = 0.5


class MeasureError(Exception):
    pass


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read_ports(p, path):
    """the bursts at the output port, each with its beats, records and cycles"""
    beats, srecs, erecs, grants, stops = [], {}, {}, [], []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        try:
            kind, cycle = parts[0], int(parts[1])
            if kind == "o" and len(parts) == 5:
                beats.append((cycle, int(parts[2]), int(parts[3], 16), int(parts[4], 16)))
            elif kind in "se" and len(parts) == 4 and parts[2] == "1":
                (srecs if kind == "s" else erecs)[cycle] = int(parts[3], 16)
            elif kind == "g" and len(parts) == 2:
                grants.append(cycle)
            elif kind == "v" and len(parts) == 2:
                stops.append(cycle)
            else:
                raise ValueError(line)
        except (ValueError, IndexError):
            raise MeasureError(f"ports.txt line {number} not understood: {line[:80]}")

    bursts, current = [], None
    for cycle, last, user, data in beats:
        start = user & 1
        src = (user >> 1) & 0xFF
        lanes = user >> (1 + p.src_w)
        if start:
            if current is not None:
                raise MeasureError(f"burst start at cycle {cycle} inside a burst")
            if cycle not in srecs:
                raise MeasureError(f"no start record with the first beat at cycle {cycle}")
            current = dict(src=src, cycles=[], lanes=[], data=[],
                           srec=p.unpack(p.srec_fields, srecs.pop(cycle)))
        if current is None:
            raise MeasureError(f"beat at cycle {cycle} outside a burst")
        current["cycles"].append(cycle)
        current["lanes"].append(lanes)
        current["data"].append(data)
        if last:
            if cycle not in erecs:
                raise MeasureError(f"no end record with the last beat at cycle {cycle}")
            current["erec"] = p.unpack(p.erec_fields, erecs.pop(cycle))
            bursts.append(current)
            current = None
    if current is not None or srecs or erecs:
        raise MeasureError("a burst without its last beat, or a record without its beat")
    return bursts, grants, stops


def symbols(p, burst, length):
    """(4, L) output symbols XI, XQ, YI, YQ of a burst"""
    mask = (1 << p.sym_w) - 1
    out = np.zeros((4, len(burst["data"]) * p.lanes), dtype=np.int64)
    for j, value in enumerate(burst["data"]):
        for pol in range(2):
            for lane in range(p.lanes):
                word = value >> (2 * p.sym_w * (pol * p.lanes + lane))
                out[2 * pol, j * p.lanes + lane] = signed(word & mask, p.sym_w)
                out[2 * pol + 1, j * p.lanes + lane] = signed((word >> p.sym_w) & mask, p.sym_w)
    return out[:, :length]


def start_estimate(p, window, srec):
    """m0 and Phi_B from the start record, in the block's time"""
    phase = signed(srec["phase"], p.phi_frac)
    offset = signed(srec["offset"], p.off_w)
    rest = offset - (phase >> 8)
    if rest % 256:
        raise MeasureError(f"seq {srec['seq']}: offset {offset} saturated or inconsistent")
    return window["t0"] + rest // 256, phase


def match(p, info, bursts):
    """pairs each window with its burst at the port, and checks them against the model"""
    windows = [w for w in info["windows"] if not w["dropped"]]
    if len(windows) != len(bursts):
        raise MeasureError(f"{len(bursts)} bursts at the port, {len(windows)} windows granted")
    for w, b in zip(windows, bursts):
        srec = b["srec"]
        if srec["seq"] != w["seq"] % (1 << p.seq_w) or b["src"] != w["src"]:
            raise MeasureError(f"burst seq {srec['seq']} src {b['src']} where seq {w['seq']} was due")
        if b["cycles"] != w["out_cycles"]:
            raise MeasureError(f"seq {w['seq']} left in cycles {b['cycles'][0]}.. where the model "
                               f"has {w['out_cycles'][0]}..")
        m0, phase = start_estimate(p, w, srec)
        drift = signed(b["erec"]["drift"], p.phi_w)
        if bool(srec["found"]) != w["found"] or m0 != signed(w["m0"], 32) or phase != w["phi"][0]:
            raise MeasureError(f"seq {w['seq']}: start record differs from the model")
        if drift != w["phi"][-1] - w["phi"][0]:
            raise MeasureError(f"seq {w['seq']}: drift {drift} differs from the model")
        b["m0"], b["phase"] = m0, phase
        if w["kind"] == "burst" and srec["found"]:
            b["error"] = m0 + w["epoch"] * p.lanes + phase / 65536 - w["start"]
    return list(zip(windows, bursts))


# figures

def throughput(p, info, pairs, grants, stops):
    misses = []
    if stops:
        misses.append(f"{len(stops)} cycles without an input beat after reset")
    if info["refused"] or len(grants) != len(info["windows"]):
        misses.append(f"{len(grants)} grants taken of {len(info['windows'])}, {info['refused']} refused")
    steps, idle = [], []
    for k, (_, burst) in enumerate(pairs):
        cycles = burst["cycles"]
        steps += [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        if k:
            idle.append(cycles[0] - pairs[k - 1][1]["cycles"][-1] - 1)
    broken = any(s != 1 for s in steps)
    if broken:
        misses.append("a burst's beats are not in consecutive cycles")
    if idle and min(idle) < 2:
        misses.append(f"{min(idle)} idle beats between bursts")
    served = len(pairs)
    fewest = min(idle) if idle else None
    text = (f"{served} of {len(info['windows'])} grants at TR_SPAN_GAP served, {len(grants)} taken, "
            f"input beats every cycle: {'no' if stops else 'yes'}, {len(steps) + served} output beats "
            f"in {served} bursts each in consecutive cycles: {'no' if broken else 'yes'}, "
            f"fewest idle beats between bursts {fewest}")
    figure = dict(served=served, windows=len(info["windows"]), fewest_idle=fewest)
    return figure, text, misses


def latency(p, info, pairs):
    worst, count, least = -1, 0, None
    for w, b in pairs:
        for k in range(w["length"]):
            j = k // p.lanes
            sample = 2 * (b["m0"] + k) + (w["phi"][j] >> 15)
            beat_cycle = w["epoch"] + sample // p.spb
            cycles = b["cycles"][j] - beat_cycle
            worst = max(worst, cycles)
            least = cycles if least is None else min(least, cycles)
            count += 1
    misses = [] if worst <= LATENCY_LIMIT else [f"latency {worst} cycles above {LATENCY_LIMIT}"]
    text = (f"{count} symbols of {len(pairs)} bursts: latency {least} to {worst} cycles "
            f"(limit {LATENCY_LIMIT})")
    return dict(symbols=count, worst=worst, least=least), text, misses


def level(p, info, pairs):
    rows, misses = [], []
    for w, b in pairs:
        y = symbols(p, b, w["length"]).astype(float)
        rms = math.sqrt(float(np.mean(y * y)))
        db = 20 * math.log10(rms / w["level"])
        rows.append(dict(level_db=w["level_db"], level=w["level"], rms=rms, error_db=db))
        if not b["srec"]["found"]:
            misses.append(f"seq {w['seq']} not found")
        elif abs(db) > LEVEL_LIMIT_DB:
            misses.append(f"seq {w['seq']} at {w['level_db']:+.1f} dB: output {db:+.2f} dB of LEVEL")
    worst = max(abs(r["error_db"]) for r in rows)
    parts = [f"{r['level_db']:+.1f} dB in: {r['error_db']:+.2f}" for r in rows]
    text = (f"output rms against LEVEL {rows[0]['level']}, dB: {', '.join(parts)}; worst {worst:.2f} "
            f"(limit {LEVEL_LIMIT_DB})")
    return dict(rows=rows, worst_db=worst), text, misses


def detect(p, info, pairs):
    bursts = [(w, b) for w, b in pairs if w["kind"] == "burst"]
    noise = [(w, b) for w, b in pairs if w["kind"] == "noise"]
    found = sum(1 for _, b in bursts if b["srec"]["found"])
    exact = sum(1 for _, b in bursts if "error" in b and abs(b["error"]) < 0.5)
    false = sum(1 for _, b in noise if b["srec"]["found"])
    text = (f"partial: {len(bursts)} bursts, {found} found, {exact} with the exact start symbol; "
            f"{len(noise)} noise windows, {false} found")
    return dict(bursts=len(bursts), found=found, exact=exact, noise=len(noise), false=false), text, []


def accuracy(p, info, pairs):
    rows = []
    for w, b in pairs:
        rows.append(dict(seq=w["seq"], found=bool(b["srec"]["found"]), error=b.get("error"),
                         float_found=w["float_found"], float_error=w["float_error"]))
    good = [r["error"] for r in rows if r["error"] is not None and abs(r["error"]) < 0.5]
    text = (f"partial: {len(rows)} bursts at {info['snr_db']:g} dB, DGD "
            f"{'random' if info['dgd_ps'] is None else str(info['dgd_ps']) + ' ps'}, {len(good)} exact, "
            f"RTL error std {np.std(good):.4f} mean {np.mean(good):+.4f}")
    return dict(rows=rows), text, []


def endtoend(p, info, pairs, folder, check):
    """the equalizer's double model on each burst at the port and on its ideally timed symbols"""
    truth = np.load(folder / "endtoend.npz")
    rows = []
    for w, b in pairs:
        k = w["index"]
        parts = truth["symbols"][k].astype(float)
        sent, theta = parts[:, 0] + 1j * parts[:, 1], truth["theta"][k]
        rtl = treq.output_snr(symbols(p, b, w["length"]), truth["training"], sent, theta)
        ideal = treq.output_snr(truth["ideal"][k].astype(np.int64), truth["training"], sent, theta)
        rows.append(dict(seq=w["seq"], found=bool(b["srec"]["found"]), error=b.get("error"),
                         ppm=w["ppm"], rtl_db=rtl, ideal_db=ideal))
    loss = np.array([r["ideal_db"] - r["rtl_db"] for r in rows])
    exact = sum(1 for r in rows if r["error"] is not None and abs(r["error"]) < 0.5)
    text = (f"partial: {len(rows)} bursts of {pairs[0][0]['length']} symbols at "
            f"{info['snr_db']:g} dB, {info['ppm']:g} ppm, {exact} with the exact start symbol, "
            f"output SNR ideal {np.mean([r['ideal_db'] for r in rows]):.3f} dB, "
            f"RTL {np.mean([r['rtl_db'] for r in rows]):.3f} dB, loss {loss.mean():+.3f} dB "
            f"(per burst {loss.min():+.3f} to {loss.max():+.3f})")

    # the long parts are judged together by trsum.py
    misses = []
    if check and abs(loss.mean()) > LOSS_LIMIT_DB:
        misses.append(f"mean loss {loss.mean():+.3f} dB against ideal timing (limit {LOSS_LIMIT_DB})")
    return dict(rows=rows), text, misses


def main():
    parser = argparse.ArgumentParser(description="Bursa-TR target figures from the port log")
    parser.add_argument("build", type=Path)
    parser.add_argument("--check", action="store_true", help="exit 1 when the figure misses")
    args = parser.parse_args()
    try:
        info = json.loads((args.build / "windows.json").read_text())
        p = trparams.build(info["build"])
        bursts, grants, stops = read_ports(p, args.build / "ports.txt")
        pairs = match(p, info, bursts)
        case = info["case"]
        if case == "throughput":
            figure, text, misses = throughput(p, info, pairs, grants, stops)
        elif case == "endtoend":
            figure, text, misses = endtoend(p, info, pairs, args.build, args.check)
        else:
            figure, text, misses = globals()[case](p, info, pairs)
    except (OSError, KeyError, ValueError, MeasureError) as error:
        print(f"MEASURE ERROR {args.build.name}: {error}")
        return 1
    figure.update(case=case, build=info["build"], seed=info["seed"], snr_db=info["snr_db"],
                  dgd_ps=info["dgd_ps"], ppm=info.get("ppm", 0.0), cycles=info["cycles"],
                  misses=misses)
    (args.build / "figure.json").write_text(json.dumps(figure))
    print(f"FIGURE {case} {info['build']} seed {info['seed']}: {text}")
    for miss in misses:
        print(f"MISS {case}: {miss}")
    return 1 if args.check and misses else 0


if __name__ == "__main__":
    sys.exit(main())
