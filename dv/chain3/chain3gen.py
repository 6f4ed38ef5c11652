#!/usr/bin/env python3
import argparse
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]

# the timing recovery's channel imports the equalizer's "channel" module, and the chain's
# generator then needs the carrier recovery's module of that name, so the first is dropped from
# the module table once the timing recovery's modules hold it
sys.path[:0] = [str(ROOT / "dv/tr/model")]
import trchannel  # noqa: E402
import trgen  # noqa: E402
import trmodel  # noqa: E402
import trparams  # noqa: E402

del sys.modules["channel"]
sys.path[:0] = [str(ROOT / "dv/chain")]
from chaingen import N, SYNC_OFFSET, T, EqSetup, carrier_recovery, eq_channel  # noqa: E402
from chaingen import eqmodel, random_word, sync_symbols, solo_cycles  # noqa: E402
from eqparams import EqParams  # noqa: E402
from params import Params  # noqa: E402

# the timing recovery's stimulus begins in reset, so its cycle c is the chain's cycle c - RESET
RESET = trgen.RESET
SNR_DB = 12.0
LEVEL_DB = 0.0
OFFSET_MAX = 3e9
SOURCES = [5, 17, 42, 99, 180, 250, 7, 133]
DATA_MIN = 384
DATA_MAX = 1024
HALF = 16

# symbols sent past a burst's granted length, so that the interpolator's last taps read signal
TAIL_SYMBOLS = 4


def tr_program(sc, p_tr, pattern):
    """identity reads, the pattern and its commit, then the settings read back"""
    sc.read(trmodel.ADDR_ID)
    sc.read(trmodel.ADDR_PARAMS)
    sc.program(pattern)
    for w in range(p_tr.pat_words):
        sc.read(trmodel.ADDR_PATTERN + 4 * w)
    sc.read(trmodel.ADDR_THR)
    sc.read(trmodel.ADDR_LEVEL)
    sc.read(trmodel.ADDR_SMOOTH)
    return sc.apb_cycle


def tr_final_reads(sc, cycle):
    sc.apb_cycle = cycle
    for k in range(len(trmodel.COUNTERS)):
        sc.read(trmodel.ADDR_COUNTERS + 4 * k)
    sc.read(trmodel.ADDR_STATUS)
    return sc.apb_cycle


def build(seed, build_name, bursts, out):
    p_tr = trparams.build(build_name)
    lanes = p_tr.lanes
    p_eq = EqParams(lanes=lanes)
    p_cr = Params(lanes=lanes)
    assert p_eq.beat_w == p_tr.beat_w == p_cr.beat_w
    assert p_eq.tuser_in_w == p_tr.tuser_in_w == p_cr.tuser_in_w
    assert p_tr.d <= T <= p_eq.t_max and N <= p_cr.n_max
    assert bursts <= len(SOURCES)

    # the channel's random stream also draws the training, sync word and data
    span_cycles = 64 + bursts * (solo_cycles(p_eq, p_cr, lanes) + (T + 64 + DATA_MAX) // lanes + 48)
    cycles = RESET + 200 + span_cycles
    sc = trgen.Scenario(p_tr, seed, f"chain3-{build_name}", cycles)
    rng = sc.rng
    eq = EqSetup(p_eq, rng)
    training = eq.training

    # the burst opens with the timing recovery's pattern, which is the head of the training
    pattern = np.asarray(training[:p_tr.d], dtype=np.int64)
    sc.pattern = pattern
    word = random_word(rng)
    tr_program(sc, p_tr, pattern)

    # the first burst leaves the timing recovery once the equalizer is set up
    solo = solo_cycles(p_eq, p_cr, lanes)
    t0 = max(trgen.first_t0(p_tr, HALF), (eq.first_start + 8) * lanes + HALF + 2)
    offsets = rng.permutation([rng.uniform(-OFFSET_MAX + k * 2 * OFFSET_MAX / bursts,
                                           -OFFSET_MAX + (k + 1) * 2 * OFFSET_MAX / bursts)
                               for k in range(bursts)])
    sources = rng.permutation(SOURCES[:bursts])
    dx, dy = eq_channel.nibbles_to_symbols(training[:T])
    sync = sync_symbols(word)
    sent_list = []
    grants = []
    for index in range(bursts):
        data = int(rng.integers(DATA_MIN, DATA_MAX))
        payload = sc.ch.qpsk(data + TAIL_SYMBOLS)
        symbols = np.stack([np.concatenate([dx, sync, payload[0]]),
                            np.concatenate([dy, sync, payload[1]])])
        length = symbols.shape[1] - TAIL_SYMBOLS
        draw = sc.ch.draw(offset=offsets[index])
        arrival = float(rng.uniform(-HALF + 1, HALF - 1))
        spec = trchannel.BurstSpec(start=sc.epoch * lanes + t0 + arrival, length=symbols.shape[1],
                                   pattern=pattern, level_db=LEVEL_DB, snr_db=SNR_DB, draw=draw,
                                   noise_margin=2 * HALF + 2 * lanes, symbols=symbols)
        truth = sc.ch.add_burst(spec)
        sc.grant(t0, HALF, length, src=int(sources[index]))
        sent_list.append(symbols[:, :length])
        grants.append(dict(t0=t0, length=length, src=int(sources[index]), draw=draw, truth=truth))
        last = (t0, length)
        step = sc.next_t0(t0, HALF, length, HALF, gap=int(rng.integers(3, 8)))
        t0 = max(step, t0 + (solo + int(rng.integers(0, 24))) * lanes)

    # timing recovery final reads after its last burst
    end = sc.end_cycle(last[0], HALF, last[1])
    apb_end = tr_final_reads(sc, end + 16)
    stim = sc.finish()
    tr_cycles = apb_end + 16
    if tr_cycles > stim.cycles:
        raise trmodel.ModelError(f"the timing recovery needs {tr_cycles} cycles, more than {stim.cycles}")
    stim.rst_n = stim.rst_n[:tr_cycles]
    stim.valid = stim.valid[:tr_cycles]
    stim.samples = stim.samples[:, :tr_cycles * p_tr.spb]
    tr_model = trmodel.write_vectors(stim, os.path.join(out, "tr"))

    # equalizer input: the timing recovery's expected output, cycle for cycle
    tr_bursts = [b for b in tr_model.bursts if not b.get("dropped")]
    if [b["src"] for b in tr_bursts] != [g["src"] for g in grants]:
        raise trmodel.ModelError("the timing recovery model does not pass the bursts that were sent")
    eq_stim = eqmodel.Stim.idle(1)
    truth = []
    for b, g, sent in zip(tr_bursts, grants, sent_list):
        count = b["beats"]
        for j, cycle in enumerate(b["out_cycles"]):
            last_beat = j == count - 1
            width = b["length"] - (count - 1) * lanes if last_beat else lanes
            eq_stim.beat(cycle - RESET, b["out"][j], start=j == 0, src=b["src"], last=last_beat,
                         lanes=width)
        truth.append(dict(src=g["src"], count=g["length"], sent=sent, step=g["draw"].step(),
                          offset=g["draw"].offset, start=b["out_cycles"][0] - RESET, tr=b,
                          arrival=g["truth"]))
    if truth[0]["start"] < eq.first_start:
        raise trmodel.ModelError("the first burst reaches the equalizer before its set-up ends")

    eq.final_reads(truth[-1]["start"] + solo)
    eq_model = eqmodel.write_vectors(p_eq, eq_stim, eq.apb, os.path.join(out, "eq"))
    header = (f"chain3 {build_name} seed {seed}: {bursts} bursts at {SNR_DB} dB, D {p_tr.d}, "
              f"W {HALF}, T {T}, N {N}, S {SYNC_OFFSET}")
    report = carrier_recovery(seed, p_eq, p_cr, eq_model, truth, word, out, header,
                              cycles_min=tr_cycles - RESET)

    # the timing recovery's own figures
    tr_lines = []
    for t in truth:
        b, arrival = t["tr"], t["arrival"]
        timing = b["m0"] + b["phi"][0] / 65536.0 - arrival.start + sc.epoch * lanes
        tr_lines.append(f"timing seq {b['seq']} src {b['src']}: found {int(b['found'])}, m0 "
                        f"{b['m0'] - (arrival.first - sc.epoch * lanes):+d} symbols from the true "
                        f"first symbol, timing error {timing:+.4f} symbol, gain {b['gain']}")
    report = report[:1] + tr_lines + report[1:]
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))


def main():
    parser = argparse.ArgumentParser(description="Vectors of the timing recovery, equalizer and "
                                                 "carrier recovery chain.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="l16", choices=sorted(trparams.BUILDS))
    parser.add_argument("--bursts", type=int, default=4)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    build(args.seed, args.build, args.bursts, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
