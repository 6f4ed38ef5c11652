#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import eqfloat  # noqa: E402
import mmse  # noqa: E402
from eqmodel import KIND_NAMES, KIND_NEW, REASON_NAMES  # noqa: E402
from eqparams import EqParams  # noqa: E402

RTL_GAP_DB = 0.3
MMSE_GAP_DB = 1.0
MMSE_RULE_SNR_DB = 12.0
AMP = 128
LAMBDA = 4096.0
SYM_BITS = 10
HEX_DIGITS = "0123456789abcdefABCDEF"


class InputError(Exception):
    pass


def hex_word(word, width, where):
    digits = -(-width // 4)
    if len(word) != digits or any(c not in HEX_DIGITS for c in word):
        raise InputError(f"{where}: '{word[:24]}' is not {digits} hex digits")
    value = int(word, 16)
    if value >> width:
        raise InputError(f"{where}: value wider than {width} bits")
    return value


def signed(values):
    return np.where(values >= 1 << (SYM_BITS - 1), values - (1 << SYM_BITS), values)


def beat_samples(word, lanes):
    """(4, lanes) of XI, XQ, YI, YQ from a beat in hex, Y lane LANES-1 leftmost"""
    digits = np.frombuffer(word.lower().encode(), dtype=np.uint8)
    nibbles = np.where(digits >= ord("a"), digits - ord("a") + 10, digits - ord("0"))
    nibbles = nibbles.astype(np.int64)
    words = (nibbles.reshape(-1, 5) << np.array([16, 12, 8, 4, 0])).sum(axis=1)
    words = words.reshape(2, lanes)[::-1, ::-1]
    i_part = signed(words & 0x3FF)
    q_part = signed(words >> 10)
    return np.stack([i_part[0], q_part[0], i_part[1], q_part[1]])


def read_lines(path):
    if not path.is_file():
        raise InputError(f"{path.name} is missing")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.strip():
            rows.append((number, line.split()))
    return rows


def read_bursts(folder, p):
    """output bursts from the dump as lists of (cycle, src, samples (4, N))"""
    tuser_w = 1 + p.src_w + p.lane_cnt_w
    beat_w = 2 * p.lanes * 2 * SYM_BITS
    bursts = []
    open_burst = None
    for number, words in read_lines(folder / "out_dump.txt"):
        where = f"out_dump.txt line {number}"
        if len(words) != 4 or not words[0].isdigit() or words[1] not in ("0", "1"):
            raise InputError(f"{where} cannot be read")
        start, src, lanes = p.unpack_tuser(hex_word(words[2], tuser_w, where))
        hex_word(words[3], beat_w, where)
        samples = beat_samples(words[3], p.lanes)
        last = words[1] == "1"
        if start:
            if open_burst is not None:
                raise InputError(f"{where}: start inside an open burst")
            open_burst = dict(cycle=int(words[0]), src=src, beats=[])
        elif open_burst is None:
            raise InputError(f"{where}: beat outside a burst")
        if last:
            if not 1 <= lanes <= p.lanes:
                raise InputError(f"{where}: tlast beat with lanes {lanes}")
            samples = samples[:, :lanes]
        open_burst["beats"].append(samples)
        if last:
            bursts.append((open_burst["cycle"], open_burst["src"],
                           np.concatenate(open_burst["beats"], axis=1)))
            open_burst = None
    if open_burst is not None:
        raise InputError("out_dump.txt ends inside a burst")
    return bursts


def read_records(folder, p):
    records = []
    for number, words in read_lines(folder / "rec_dump.txt"):
        where = f"rec_dump.txt line {number}"
        if len(words) != 2 or not words[0].isdigit():
            raise InputError(f"{where} cannot be read")
        records.append((int(words[0]), p.unpack_record(hex_word(words[1], p.eq_rec_w, where))))
    return records


def evaluate(folder):
    truth_path = folder / "truth.npz"
    if not truth_path.is_file():
        raise InputError("truth.npz is missing")
    truth = np.load(truth_path)
    t, m, payload = int(truth["t"]), int(truth["m"]), int(truth["payload"])
    ntaps, snr = int(truth["ntaps"]), float(truth["snr"])
    p = EqParams(lanes=int(truth["lanes"]), ntaps=ntaps)
    received = truth["received"]
    count = received.shape[0]

    bursts = read_bursts(folder, p)
    records = read_records(folder, p)
    if len(bursts) != count or len(records) != count:
        raise InputError(f"{len(bursts)} output bursts and {len(records)} records for {count} "
                         f"input bursts")

    first, last = t, t + payload
    rows = []
    fallbacks = []
    for index in range(count):
        cycle, src, y_rtl = bursts[index]
        rec_cycle, record = records[index]
        if src != int(truth["sources"][index]) or record["src"] != src or rec_cycle != cycle:
            raise InputError(f"burst {index}: source {src}, record of source {record['src']} "
                             f"in cycle {rec_cycle}, expected source "
                             f"{int(truth['sources'][index])} in cycle {cycle}")
        x = received[index].astype(np.int64)
        if y_rtl.shape != x.shape:
            raise InputError(f"burst {index}: {y_rtl.shape[1]} output symbols for {x.shape[1]} in")
        if record["kind"] != KIND_NEW:
            fallbacks.append((index, REASON_NAMES[record["reason"]], KIND_NAMES[record["kind"]]))
        parts = truth["symbols"][index].astype(float)
        symbols, theta = parts[:, 0] + 1j * parts[:, 1], truth["theta"][index]

        fit = eqfloat.solve(x, truth["nibbles"], t, m, ntaps, amp=AMP, lam=LAMBDA)
        y_double = eqfloat.fir(x, fit["taps"], ntaps)
        known = mmse.taps(truth["response"][index], float(truth["sigma"][index]), ntaps, amp=AMP)
        y_mmse = eqfloat.fir(x, known, ntaps)
        rows.append([mmse.output_snr(y, symbols, theta, AMP, first, last)
                     for y in (y_rtl, y_double, y_mmse)])
    return dict(snr=snr, t=t, m=m, payload=payload, rows=np.array(rows), fallbacks=fallbacks)


def main():
    parser = argparse.ArgumentParser(
        description="Output SNR of a top-level accuracy test against its models.")
    parser.add_argument("build", type=Path, help="the test's folder")
    parser.add_argument("--report", action="store_true", help="print the figures without limits")
    args = parser.parse_args()

    try:
        result = evaluate(args.build)
    except InputError as error:
        print(f"accuracy: FAIL {error}")
        return 1

    rows = result["rows"]
    rtl, double, known = rows.mean(axis=0)
    rtl_gap = rtl - double
    mmse_gap = known - double
    print(f"accuracy: SNR {result['snr']:g} dB, T {result['t']}, M {result['m']}, "
          f"{len(rows)} bursts, SNR over {result['payload']} payload symbols")
    print(f"accuracy: mean output SNR RTL {rtl:.2f} dB, double {double:.2f} dB, "
          f"MMSE {known:.2f} dB")
    print(f"accuracy: RTL - double {rtl_gap:+.3f} dB, MMSE - double {mmse_gap:+.3f} dB")
    print(f"accuracy: per burst RTL - double from {np.min(rows[:, 0] - rows[:, 1]):+.3f} to "
          f"{np.max(rows[:, 0] - rows[:, 1]):+.3f} dB, MMSE - double from "
          f"{np.min(rows[:, 2] - rows[:, 1]):+.3f} to {np.max(rows[:, 2] - rows[:, 1]):+.3f} dB")
    print(f"accuracy: {len(result['fallbacks'])} fallbacks")
    for index, reason, kind in result["fallbacks"]:
        print(f"accuracy: burst {index} fell back, reason {reason}, {kind} set")

    # a fallback at 12 dB and above means the engine was busy, which the spacing rules out
    misses = []
    strict = result["snr"] >= MMSE_RULE_SNR_DB
    if result["fallbacks"] and strict:
        misses.append(f"{len(result['fallbacks'])} trained bursts fell back")
    if not args.report:
        if abs(rtl_gap) > RTL_GAP_DB:
            misses.append(f"RTL {rtl_gap:+.3f} dB from the double model (limit {RTL_GAP_DB})")
        if strict and abs(mmse_gap) > MMSE_GAP_DB:
            misses.append(f"double model {mmse_gap:+.3f} dB from the MMSE equalizer "
                          f"(limit {MMSE_GAP_DB})")
    if misses:
        print(f"accuracy: FAIL {'; '.join(misses)}")
        return 1
    print("accuracy: report only, no limits" if args.report else "accuracy: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
