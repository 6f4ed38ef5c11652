#!/usr/bin/env python3
"""Window beats and the reference model's results for the estimator testbench."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from channel import Channel  # noqa: E402
from gen import beats_hex  # noqa: E402
from params import Params  # noqa: E402
from refmodel import (DEADLINE_TAIL, REASON_BUSY, REASON_NONE, REASON_QUALITY, FragileSchedule,  # noqa: E402
                      Model, burst_symbols, estimate_windows, lag_sums, pow4, schedule,
                      schedule_variants)
from scenario import Scenario, noise_burst, signal_burst, zero_burst  # noqa: E402

TAG_BURST, TAG_BEAT, TAG_LAG, TAG_TABLE, TAG_END = 1, 2, 3, 4, 0
THR_RESET = 0x0F5C
EDGE = 1 / 8
EARLY_WRITE = 9
EARLY_START = 21


def params_from(defines):
    values = {"BCR_LANES": 64, "BCR_N_MAX": 1024, "BCR_M_MAX": 16}
    for item in defines:
        key, value = item.split("=")
        values[key] = int(value)
    return Params(lanes=values["BCR_LANES"], n_max=values["BCR_N_MAX"], m_max=values["BCR_M_MAX"])


def legal_n(p):
    return [n for n in range(p.n_min, p.n_max + 1, p.n_step)]


# plans: one item per burst, with its settings, symbols, source and the idle cycles before it

class Planner:
    def __init__(self, p, seed, case):
        self.p = p
        self.rng = np.random.default_rng([seed, sum(map(ord, case))])
        self.channel = Channel(seed, case)
        self.items = []
        self.sources = [int(v) for v in self.rng.choice(256, size=6, replace=False)]

    def src(self):
        return int(self.rng.choice(self.sources))

    def tone(self, count, freq=None, snr_db=None, scale=1.0):
        if freq is None:
            freq = self.rng.uniform(-0.9, 0.9) * EDGE * self.p.baud
        sym, _ = signal_burst(self.channel, count, snr_db=snr_db, freq=freq, scale=scale)
        return sym

    def add(self, sym, n, m, thr=THR_RESET, gap=0, src=None, tlast=True):
        item = {"sym": sym, "n": n, "m": m, "thr": thr, "gap": gap, "tlast": tlast,
                "src": self.src() if src is None else src}
        self.items.append(item)
        return item

    def quiet(self):
        # enough for any earlier job and its result to finish
        return self.p.delay_beats + 40


def plan_normal(pl, count):
    p, rng = pl.p, pl.rng
    sizes = legal_n(p)
    for index in range(count):
        n = sizes[index % len(sizes)] if index < len(sizes) else int(rng.choice(sizes))
        m = 1 + index % p.m_max
        extra = int(rng.integers(0, 3)) * p.lanes + int(rng.integers(0, p.lanes))
        snr = rng.choice([None, 30.0, 18.0, 12.0])
        scale = float(rng.choice([1.0, 1.0, 0.5, 1.6]))
        sym = pl.tone(n + extra, snr_db=None if snr is None else float(snr), scale=scale)
        pl.add(sym, n, m, gap=pl.quiet())


def plan_edge(pl, count):
    p, rng = pl.p, pl.rng
    sizes = legal_n(p)
    for index in range(count):
        n = int(rng.choice(sizes))
        m = int(rng.choice([v for v in (1, 2, 3, 4, 7, 8, p.m_max - 1, p.m_max) if 1 <= v <= p.m_max]))
        # both sides of baud/8, where lag 1 wraps, from 3% inside to 3% outside
        sign = 1 if index % 2 == 0 else -1
        freq = sign * EDGE * p.baud * (1 + rng.uniform(-0.03, 0.03))
        snr = rng.choice([None, 25.0])
        sym = pl.tone(n, freq=freq, snr_db=None if snr is None else float(snr))
        pl.add(sym, n, m, gap=pl.quiet())["freq"] = freq


def plan_short(pl, count):
    p, rng = pl.p, pl.rng
    sizes = legal_n(p)
    for index in range(count):
        n = int(rng.choice(sizes))
        m = int(rng.integers(1, p.m_max + 1))
        kind = index % 6
        if kind == 0:
            size = int(rng.integers(1, p.n_min))
        elif kind == 1:
            size = int(rng.choice([2 * m, 2 * m + 1, 1, p.n_min - 1, p.n_min]))
        elif kind == 2:
            # a burst shorter than N whose window still counts
            size = int(rng.integers(p.n_min, n + 1))
        elif kind == 3:
            size = int(rng.choice([p.lanes, p.lanes + 1, 2 * p.lanes - 1, p.n_min + 1]))
        else:
            size = n + int(rng.integers(0, 2 * p.lanes))
        size = max(1, size)
        sym = pl.tone(size, snr_db=20.0)
        if kind == 4 and size > p.lanes:
            # cut short by an idle cycle: the window keeps the full beats received
            beats = int(rng.integers(1, -(-size // p.lanes)))
            pl.add(sym[:, :beats * p.lanes], n, m, gap=pl.quiet(), tlast=False)
            pl.items[-1]["cut"] = True
        else:
            pl.add(sym, n, m, gap=pl.quiet())


def plan_quality(pl, count):
    p, rng = pl.p, pl.rng
    sizes = legal_n(p)
    for index in range(count):
        n = int(rng.choice(sizes))
        m = int(rng.integers(1, p.m_max + 1))
        kind = index % 5
        thr = int(rng.choice([THR_RESET, THR_RESET, 0, 0x4000, 0xFFFF]))
        if kind == 0:
            sym = zero_burst(n)
        elif kind == 1:
            sym = noise_burst(pl.channel, n, float(rng.choice([128.0, 60.0, 300.0])))
        elif kind == 2:
            # a weak tone far under the noise
            sym = pl.tone(n, snr_db=-12.0)
        elif kind == 3 and index % 2:
            # noise clipped to the input range, which saturates the fourth power
            sym = noise_burst(pl.channel, n, 2000.0)
        else:
            # good estimates that fill the table for later fallbacks
            sym = pl.tone(n, snr_db=15.0)
            thr = THR_RESET
        pl.add(sym, n, m, thr=thr, gap=pl.quiet())


def plan_b2b(pl, count):
    p, rng = pl.p, pl.rng
    n = min(512, p.n_max)
    m = p.m_max
    job = p.job_cycles(n, m)
    beats = n // p.lanes
    index = 0
    while index < count:
        phase = (index // 24) % 4
        if phase == 0:
            # at the sustained rate, every burst estimated
            pl.add(pl.tone(n, snr_db=20.0), n, m, gap=max(0, job - beats) if index % 24 else pl.quiet())
        elif phase == 1:
            # full windows with no gap: one job waits, and bursts that find both slots taken are refused
            pl.add(pl.tone(n, snr_db=20.0), n, m, gap=0 if index % 24 else pl.quiet())
        elif phase == 2:
            # one-beat bursts at the start spacing: refused for want of a slot, or short
            pl.add(pl.tone(p.lanes, snr_db=20.0), n, m, gap=p.start_spacing - 1 if index % 24 else pl.quiet())
        else:
            # short jobs of one or two lags, two results in the solver at once
            small = p.n_min
            pl.add(pl.tone(small, snr_db=20.0), small, int(rng.integers(1, min(2, p.m_max) + 1)),
                   gap=0 if index % 24 else pl.quiet())
        index += 1


def plan_deadline(pl, count):
    p, rng = pl.p, pl.rng
    big = p.job_cycles(p.n_max, p.m_max)
    for index in range(count):
        kind = index % 4
        if kind == 0:
            # a full-size job, then a full window right behind it that cannot finish in time
            pl.add(pl.tone(p.n_max, snr_db=20.0), p.n_max, p.m_max, gap=pl.quiet())
            pl.add(pl.tone(p.n_max, snr_db=20.0), p.n_max, p.m_max, gap=0)
        elif kind == 1:
            # a small job behind a full-size one waits for the correlator and still makes it
            pl.add(pl.tone(p.n_max, snr_db=20.0), p.n_max, p.m_max, gap=pl.quiet())
            pl.add(pl.tone(p.n_min, snr_db=20.0), p.n_min, 1, gap=0)
        elif kind == 2:
            # three full windows in a row: both waiting jobs miss their deadline
            for k in range(3):
                pl.add(pl.tone(p.n_max, snr_db=20.0), p.n_max, p.m_max, gap=0 if k else pl.quiet())
        else:
            # windows that wait a random time behind a full-size job
            n = int(rng.choice(legal_n(p)))
            m = int(rng.integers(1, p.m_max + 1))
            pl.add(pl.tone(p.n_max, snr_db=20.0), p.n_max, p.m_max, gap=pl.quiet())
            pl.add(pl.tone(n, snr_db=20.0), n, m, gap=int(rng.integers(0, big)))


def plan_mixed(pl, count):
    p, rng = pl.p, pl.rng
    sizes = legal_n(p)
    for _ in range(count):
        n = int(rng.choice(sizes))
        m = int(rng.integers(1, p.m_max + 1))
        size = int(rng.choice([n, n, n + 100, int(rng.integers(1, n + 1))]))
        kind = rng.random()
        if kind < 0.1:
            sym = zero_burst(size)
        elif kind < 0.2:
            sym = noise_burst(pl.channel, size)
        else:
            sym = pl.tone(size, snr_db=float(rng.choice([8.0, 15.0, 30.0])))
        gap = int(rng.choice([0, 2, int(rng.integers(0, p.job_cycles(n, m) + 1)), pl.quiet()]))
        pl.add(sym, n, m, thr=int(rng.choice([THR_RESET, THR_RESET, 0x2000])), gap=gap)


def plan_boundary(pl, count):
    # a waiting job behind a full-size one, swept in steps of one cycle across its deadline;
    # each waiting burst has a source of its own, so either outcome leaves the others alone
    p, rng = pl.p, pl.rng
    first = p.job_cycles(p.n_max, p.m_max)
    beats = p.n_max // p.lanes
    free = [v for v in range(256) if v not in pl.sources]
    lowest = max(beats, EARLY_START) + 12
    for index in range(count):
        for _ in range(50):
            n = int(rng.choice(legal_n(p)))
            m = int(rng.integers(1, p.m_max + 1))
            edge = first + p.job_cycles(n, m) + DEADLINE_TAIL - p.delay_beats
            if edge >= lowest:
                break
        spacing = max(beats, EARLY_START, edge + index % 25 - 12)
        pl.add(pl.tone(p.n_max, snr_db=20.0), p.n_max, p.m_max, gap=pl.quiet())
        pl.add(pl.tone(n, snr_db=20.0), n, m, gap=spacing - beats, src=free[index % len(free)])
        pl.items[-1].update(own=True, early=True)


def plan_reuse(pl, count):
    # a one-beat burst swept across the cycle in which a job of several passes frees its slot, so
    # that one of them takes the slot while the job's last lag pairs are still in the correlator
    p = pl.p
    n = p.n_min
    beats = n // p.lanes
    job = p.job_cycles(n, p.m_max)
    for index in range(count):
        pl.add(pl.tone(n, snr_db=20.0), n, p.m_max, gap=pl.quiet())
        pl.add(pl.tone(p.lanes, snr_db=20.0), n, p.m_max, gap=job - beats - 8 + index % 17)


PLANS = {"normal": plan_normal, "edge": plan_edge, "short": plan_short, "quality": plan_quality,
         "b2b": plan_b2b, "deadline": plan_deadline, "mixed": plan_mixed,
         "boundary": plan_boundary, "reuse": plan_reuse}
OPEN = {"boundary"}


# scenario and model

def build(p, seed, case, items):
    sc = Scenario(p, seed, case)
    # the ingress stand-in admits and taps on its own timing, so no slot timing is exact
    sc.exact_timing = ()
    current = None
    previous = None
    sc.idle(16)
    for key, item in enumerate(items):
        cfg = (item["n"], item["m"], item["thr"])
        if cfg != current and item.get("early"):
            # written while the burst before is still arriving, to keep the spacing
            sc.write(previous + EARLY_WRITE, "EST_CFG", item["n"] | (item["m"] << 16))
            sc.write(previous + EARLY_WRITE, "QUAL_THR", item["thr"])
            current = cfg
        elif cfg != current:
            # settings change well away from any burst start
            sc.idle(12)
            sc.write(sc.now, "EST_CFG", item["n"] | (item["m"] << 16))
            sc.write(sc.now, "QUAL_THR", item["thr"])
            sc.idle(14)
            current = cfg
        sc.idle(item["gap"])
        if item.get("early"):
            sc.until(previous + EARLY_START)
        previous = sc.burst(item["sym"], item["src"], tlast=item["tlast"], tag=key)
        if not item["tlast"]:
            sc.idle(1)
    sc.idle(p.delay_beats + 40)
    return sc


def admission_fragile(p, model):
    # the model's fragility test compares outcomes only, and the admission itself must hold too
    starts = []
    nominal = schedule(p, model.bursts, schedule_variants()[0])
    for timing in schedule_variants()[1:]:
        other = schedule(p, model.bursts, timing)
        for burst, a, b in zip(model.bursts, nominal, other):
            if a[1] != b[1] and burst.t0 not in starts:
                starts.append(burst.t0)
    return sorted(starts)


def settle(p, seed, case, items, tries=300):
    # moves the earliest fragile burst later until every decision is clear of its boundary
    for _ in range(tries):
        sc = build(p, seed, case, items)
        try:
            model = Model(p, sc).run()
            starts = admission_fragile(p, model)
            if starts:
                raise FragileSchedule(starts)
            return sc, model
        except FragileSchedule as error:
            keys = sorted(sc.tags[t0] for t0 in error.starts if t0 in sc.tags)
            if not keys:
                raise
            items[keys[0]]["gap"] += 5
    raise SystemExit(f"{case}: the schedule did not settle")


def open_run(p, seed, case, items):
    # decisions near their boundary stay open, and the testbench takes either outcome
    sc = build(p, seed, case, items)
    sc.allow_fragile = True
    model = Model(p, sc).run()
    if admission_fragile(p, model):
        raise SystemExit(f"{case}: an admission lies near its boundary")
    for burst in model.fragile:
        if not items[sc.tags[burst.t0]].get("own"):
            raise SystemExit(f"{case}: burst at {burst.t0} is open and shares its source")
    return sc, model


def alternative(p, sc, burst):
    # the other outcome of an open busy decision, for a source that no other burst uses
    alt = {"estimated": 0, "reason": REASON_BUSY, "est": 0, "quality": 0, "reliable": 0,
           "step": 0, "fallback": 1, "no_stored": 1}
    if not burst.estimated:
        window = tuple(burst_symbols(p, sc, burst)[:, :burst.window])
        result = estimate_windows(p, [window], [burst.cfg["M"]], [burst.cfg["thr"]])[0]
        reliable = bool(result["reliable"])
        alt.update(estimated=1, est=result["est"], quality=result["quality"],
                   reliable=int(reliable), reason=REASON_NONE if reliable else REASON_QUALITY,
                   step=result["est"] if reliable else 0, fallback=int(not reliable),
                   no_stored=int(not reliable))
    return alt


def lag_pairs(p, burst, window):
    passes = -(-burst.cfg["M"] // 2)
    zr = np.zeros((1, 2, window.shape[1]), dtype=np.int64)
    zi = np.zeros_like(zr)
    zr[0, 0], zi[0, 0] = pow4(p, window[0], window[1])
    zr[0, 1], zi[0, 1] = pow4(p, window[2], window[3])
    c0, lags_re, lags_im = lag_sums(zr, zi, 2 * passes)
    lags = [(int(lags_re[0, m]), int(lags_im[0, m])) for m in range(1, 2 * passes + 1)]
    return int(c0[0]), lags


def hex64(value):
    return "%x" % (value & ((1 << 64) - 1))


def write(p, sc, model, items, path):
    lines = [f"{p.lanes} {p.n_max} {p.m_max} {p.delay_beats} {len(model.bursts)}"]
    counts = {"est": 0, "busy": 0, "short": 0, "refused": 0, "reliable": 0, "stored": 0,
              "no stored": 0, "wrapped": 0, "open": 0}
    for burst in model.bursts:
        item = items[sc.tags[burst.t0]]
        # past baud/8 the estimate wraps to the other side of the range
        if burst.estimated and "freq" in item and (burst.est < 0) != (item["freq"] < 0):
            counts["wrapped"] += 1
        if burst.fallback:
            counts["no stored" if burst.no_stored else "stored"] += 1
        sym = burst_symbols(p, sc, burst)
        window = sym[:, :burst.window]
        beats = max(1, -(-burst.window // p.lanes))
        lanes_last = burst.window - (beats - 1) * p.lanes
        open_burst = burst in model.fragile
        alt = alternative(p, sc, burst) if open_burst else None
        c0, lags = (0, [])
        if burst.estimated or (alt and alt["estimated"]):
            c0, lags = lag_pairs(p, burst, window)
        fields = [TAG_BURST, burst.seq, burst.t0, burst.src, burst.cfg["N"], burst.cfg["M"],
                  burst.cfg["thr"], burst.window, beats, lanes_last, int(burst.admitted),
                  int(burst.estimated), int(burst.short), burst.reason, hex64(burst.est),
                  burst.quality, int(burst.reliable), hex64(burst.step), int(burst.fallback),
                  int(burst.no_stored), hex64(c0), len(lags) // 2, int(open_burst)]
        if alt:
            fields += [alt["estimated"], alt["reason"], hex64(alt["est"]), alt["quality"],
                       alt["reliable"], hex64(alt["step"]), alt["fallback"], alt["no_stored"]]
            counts["open"] += 1
        lines.append(" ".join(str(v) for v in fields))
        refs = burst.beat_refs[:beats]
        lines += [f"{TAG_BEAT} {text}" for text in beats_hex(np.stack([sc.beat_store[r] for r in refs]))]
        for k in range(0, len(lags), 2):
            (ar, ai), (br, bi) = lags[k], lags[k + 1]
            lines.append(f"{TAG_LAG} {hex64(ar)} {hex64(ai)} {hex64(br)} {hex64(bi)}")
        kind = "est" if burst.estimated else ("short" if burst.short else "busy")
        counts[kind] += 1
        counts["refused"] += int(not burst.admitted)
        counts["reliable"] += int(burst.estimated and burst.reliable)
    for entry in range(256):
        valid = model.regs.valid[entry]
        lines.append(f"{TAG_TABLE} {entry} {int(valid)} {model.regs.table[entry] if valid else 0:x}")
    lines.append(str(TAG_END))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(PLANS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=40)
    parser.add_argument("--define", action="append", default=[])
    args = parser.parse_args()

    p = params_from(args.define)
    planner = Planner(p, args.seed, args.case)
    PLANS[args.case](planner, args.bursts)
    planned = [item["gap"] for item in planner.items]
    if args.case in OPEN:
        sc, model = open_run(p, args.seed, args.case, planner.items)
    else:
        sc, model = settle(p, args.seed, args.case, planner.items)
    moved = sum(1 for item, gap in zip(planner.items, planned) if item["gap"] != gap)
    os.makedirs(args.out, exist_ok=True)
    counts = write(p, sc, model, planner.items, os.path.join(args.out, "vectors.txt"))
    print(f"{args.case}: {len(model.bursts)} bursts over {sc.now} cycles, " +
          ", ".join(f"{k} {v}" for k, v in counts.items()) + f", {moved} moved off a boundary")


if __name__ == "__main__":
    main()
