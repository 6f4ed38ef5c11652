"""Stimulus and expected outputs of the bcr_tr_egress testbench, cycle by cycle.

The model follows the Bursa-TR interface specification (Output stream,
Records) with the egress's one register stage of the microarchitecture: the
outputs of a cycle are those of the interpolator's beat one cycle before, and
zero outside bursts.
"""

import argparse

import numpy as np

SYM_W = 10
SRC_W = 8
SEQ_W = 8
PHI_W = 18
OFF_W = 18
G_W = 16
ES_W = 12
Z_W = 12
EVENTS = ("grant", "range", "late", "order", "overlap", "found", "not_found", "limit", "gap")


def clog2(value):
    return (value - 1).bit_length()


class Params:
    def __init__(self, lanes, d):
        self.lanes = lanes
        self.d = d
        self.lane_cnt_w = clog2(lanes + 1)
        self.beat_w = 2 * lanes * 2 * SYM_W
        e_w = ES_W + clog2(d)
        c_w = Z_W + 2 + clog2(d)
        self.srec_bits = G_W + e_w + 2 * c_w + 16 + OFF_W + 1 + SRC_W + SEQ_W
        self.erec_bits = 1 + PHI_W + SRC_W + SEQ_W
        self.srec_w = 8 * -(-self.srec_bits // 8)
        self.erec_w = 8 * -(-self.erec_bits // 8)
        self.tuser_w = self.lane_cnt_w + SRC_W + 1


def random_bits(rng, bits):
    value = 0
    for shift in range(0, bits, 32):
        value |= int(rng.integers(0, 1 << 32)) << shift
    return value & ((1 << bits) - 1)


def mask_lanes(p, beat, count):
    lane_bits = 2 * SYM_W
    half = p.lanes * lane_bits
    keep = (1 << (count * lane_bits)) - 1
    return (beat & keep) | (((beat >> half) & keep) << half)


class Run:
    def __init__(self, p, rng):
        self.p = p
        self.rng = rng
        self.inputs = []

    def cycle(self, rst_n=1, valid=0, first=0, last=0, lanes=None):
        p = self.p
        rng = self.rng
        if lanes is None:
            lanes = int(rng.integers(0, 1 << p.lane_cnt_w))
        if not valid:
            first = int(rng.integers(0, 2))
            last = int(rng.integers(0, 2))
        self.inputs.append({
            "rst_n": rst_n, "valid": valid, "first": first, "last": last, "lanes": lanes,
            "src": int(rng.integers(0, 256)), "srec": random_bits(rng, p.srec_bits),
            "erec": random_bits(rng, p.erec_bits), "beat": random_bits(rng, p.beat_w)})

    def idle(self, count, rst_n=1):
        for _ in range(count):
            self.cycle(rst_n=rst_n)

    def burst(self, length, cut=None):
        """A burst of length symbols in consecutive beats, reset in beat cut if given."""
        lanes = self.p.lanes
        beats = -(-length // lanes)
        for j in range(beats):
            if cut is not None and j == cut:
                return
            last = j == beats - 1
            self.cycle(valid=1, first=int(j == 0), last=int(last),
                       lanes=length - (beats - 1) * lanes if last else None)

    def expected(self):
        p = self.p
        rows = []
        prev = None
        for now in self.inputs:
            out = {"chk": 0, "tvalid": 0, "tdata": 0, "tuser": 0, "tlast": 0, "sv": 0, "srec": 0,
                   "ev": 0, "erec": 0, "events": 0}
            if prev is not None:
                out["chk"] = 1
                if prev["rst_n"] and prev["valid"]:
                    last = prev["last"]
                    first = prev["first"]
                    count = prev["lanes"] if last else p.lanes
                    out.update(
                        tvalid=1, tdata=mask_lanes(p, prev["beat"], count),
                        tuser=first | (prev["src"] << 1) | (count << (1 + SRC_W)),
                        tlast=last, sv=first, srec=prev["srec"] if first else 0, ev=last,
                        erec=prev["erec"] if last else 0)
                    if last and prev["erec"] >> (p.erec_bits - 1):
                        out["events"] = 1 << EVENTS.index("limit")
            rows.append(out)
            prev = now
        return rows

    def write(self, path):
        p = self.p
        rows = self.expected()
        with open(path, "w") as handle:
            handle.write(f"{p.lanes} {p.srec_bits} {p.erec_bits} {len(rows)}\n")
            for i, o in zip(self.inputs, rows):
                handle.write(
                    f"{i['rst_n']} {i['valid']} {i['first']} {i['last']} {i['lanes']:x} "
                    f"{i['src']:x} {i['srec']:x} {i['erec']:x} {i['beat']:x} "
                    f"{o['chk']} {o['tvalid']} {o['tdata']:x} {o['tuser']:x} {o['tlast']} "
                    f"{o['sv']} {o['srec']:x} {o['ev']} {o['erec']:x} {o['events']:x}\n")


def scenario_framing(run):
    """Bursts of one, two and many beats, and every lane count of the last beat."""
    p = run.p
    rng = run.rng
    run.idle(2, rst_n=0)
    run.idle(2)
    for count in range(1, p.lanes + 1):
        run.burst(count)
        run.idle(int(rng.integers(0, 3)))
    for count in range(1, p.lanes + 1):
        run.burst(p.lanes + count)
        run.idle(int(rng.integers(0, 3)))
    for length in (3 * p.lanes, 5 * p.lanes + 1, 9 * p.lanes - 1, 12 * p.lanes):
        run.burst(length)
        run.idle(2)

    # back to back, and a limit on a one-beat burst
    run.burst(p.lanes)
    run.burst(2 * p.lanes)
    run.burst(1)
    run.idle(3)


def scenario_random(run, bursts, resets):
    p = run.p
    rng = run.rng
    run.idle(2, rst_n=0)
    run.idle(1)
    cut_at = set(int(v) for v in rng.choice(np.arange(5, bursts), size=resets, replace=False))
    for index in range(bursts):
        beats = int(rng.choice([1, 2, int(rng.integers(3, 12))]))
        length = (beats - 1) * p.lanes + int(rng.integers(1, p.lanes + 1))
        if index in cut_at and beats > 1:
            run.burst(length, cut=int(rng.integers(1, beats)))
            run.idle(int(rng.integers(1, 4)), rst_n=0)
        else:
            run.burst(length)
        run.idle(int(rng.choice([0, 1, 2, 2, 3, 7])))
    run.idle(3)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=("framing", "random"))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--d", type=int, default=128)
    parser.add_argument("--bursts", type=int, default=60)
    parser.add_argument("--resets", type=int, default=2)
    args = parser.parse_args()

    p = Params(args.lanes, args.d)
    run = Run(p, np.random.default_rng(args.seed))
    if args.scenario == "framing":
        scenario_framing(run)
        # a reset in the middle of a burst, then one more burst
        run.burst(4 * p.lanes, cut=2)
        run.idle(2, rst_n=0)
        run.burst(2 * p.lanes - 1)
        run.idle(2)
    else:
        scenario_random(run, args.bursts, args.resets)
    run.write(args.out)
    print(f"{args.scenario}: {len(run.inputs)} cycles")


if __name__ == "__main__":
    main()
