#!/usr/bin/env python3
import argparse
import os
import sys


def read_expected(path):
    delay = None
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if words[:2] == ["#", "delay_beats"] and len(words) == 3:
                delay = int(words[2])
                continue
            if len(words) != 4 or not all(w.isdigit() for w in words):
                raise SystemExit(f"FAIL check_pushes: {path} line {number} cannot be read")
            rows.append(tuple(int(w) for w in words))
    if delay is None:
        raise SystemExit(f"FAIL check_pushes: {path} gives no delay_beats")
    return delay, rows


def read_seen(path):
    cycles = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if len(words) != 2 or not all(w.isdigit() for w in words):
                raise SystemExit(f"FAIL check_pushes: {path} line {number} cannot be read")
            cycles.append(int(words[0]))
    return cycles


def main():
    parser = argparse.ArgumentParser(description="result pushes of the design against the model")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    delay, rows = read_expected(os.path.join(args.out, "push_exp.txt"))
    seen = read_seen(os.path.join(args.out, "push.txt"))

    # The model counts pushes in cycles at the input port and the testbench sees them inside
    # the block, a fixed number of cycles later that the specification does not give. The
    # pushes are compared relative to the first one, so that offset drops out.
    if len({segment for segment, _, _, _ in rows}) != 1:
        raise SystemExit("FAIL check_pushes: the scenario has more than one reset segment")
    if not rows:
        raise SystemExit("FAIL check_pushes: the scenario has no burst")
    if len(seen) != len(rows):
        raise SystemExit(f"FAIL check_pushes: {len(seen)} pushes seen for {len(rows)} bursts")
    offset = seen[0] - rows[0][2]
    wrong = [(k, row, cycle) for k, (row, cycle) in enumerate(zip(rows, seen)) if cycle - row[2] != offset]
    for k, (_, t0, push, _), cycle in wrong[:10]:
        print(f"burst {k} (first beat {t0}): pushed {cycle - seen[0]} cycles after the first push, "
              f"{push - rows[0][2]} by the model")

    estimated = [(t0 + delay - 2 - push, t0, cycle) for (_, t0, push, est), cycle in zip(rows, seen) if est]
    if estimated:
        margin, t0, cycle = min(estimated)
        print(f"check_pushes: {len(rows)} pushes, worst margin of an estimated result {margin} cycles "
              f"at the input port (first beat {t0}), {t0 + delay - 1 - cycle} cycles as the testbench "
              f"counts them")
    if wrong:
        print(f"FAIL check_pushes: {len(wrong)} of {len(rows)} pushes away from the model's cycles")
        return 1
    print(f"check_pushes: all {len(rows)} pushes in the model's cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
