#!/usr/bin/env python3
import argparse
import importlib.util
import os
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]

# the carrier recovery model goes first on the path, because its scenario module imports
# "channel" and the equalizer model has a module of that name too; the equalizer's channel
# is loaded under a name of its own
sys.path[:0] = [str(ROOT / "dv/model"), str(ROOT / "dv/eq/model")]

import eqmodel  # noqa: E402
from channel import sync_symbols  # noqa: E402
from eqparams import EqParams  # noqa: E402
from gen import beats_hex  # noqa: E402
from params import Params  # noqa: E402
from refmodel import Model  # noqa: E402
from scenario import ADDR as CR_ADDR, COUNTER_NAMES, Scenario, random_word  # noqa: E402

_spec = importlib.util.spec_from_file_location("eq_channel", ROOT / "dv/eq/model/channel.py")
eq_channel = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(eq_channel)

RESET_CYCLES = 4
BURSTS = 6
SOURCES = [5, 17, 42, 99, 180, 250]
SNR_DB = 12.0
OFFSET_MAX = 3e9

# equalizer settings
T = 512
EQ_M = 16
AMP = 128
LAMBDA = 4096
EQ_THR = 0x8000
EQ_ADDR = {"ID": 0x000, "PARAMS": 0x004, "TRAIN": 0x008, "AMP": 0x00C, "LAMBDA": 0x010,
           "THR": 0x014, "BANK": 0x018, "STATUS": 0x020, "COUNTERS": 0x100, "TRAIN_MEM": 0x800}
EQ_COUNTERS = 8

# carrier recovery settings, with the sync word right behind the training
N = 512
CR_M = 16
QUAL_THR = 0x0F5C
CPE_L = 8
SYNC_THR = 0x80
SYNC_OFFSET = T // 64


def unhex(text, lanes):
    """one beat of tdata hex as (4, lanes) of XI, XQ, YI, YQ"""
    value = int(text, 16)
    beat = np.zeros((4, lanes), dtype=np.int64)
    for index in range(2 * lanes):
        word = (value >> (20 * index)) & 0xFFFFF
        pol, lane = divmod(index, lanes)
        for part in range(2):
            field = (word >> (10 * part)) & 0x3FF
            beat[2 * pol + part, lane] = field - 1024 if field & 0x200 else field
    return beat


def sent_beats(lanes, sent, count, first):
    """sent symbols as +-128 from burst symbol first on, zero elsewhere, in beats"""
    beats = -(-count // lanes)
    flat = np.zeros((4, beats * lanes), dtype=np.int64)
    for pol in range(2):
        flat[2 * pol, first:count] = 128 * np.sign(sent[pol, first:count].real)
        flat[2 * pol + 1, first:count] = 128 * np.sign(sent[pol, first:count].imag)
    return flat.reshape(4, beats, lanes).transpose(1, 0, 2)


def make_burst(channel, training, word, data, offset):
    """training, then the sync word on both polarizations, then data random symbols"""
    draw = channel.draw(offset=offset)
    dx, dy = eq_channel.nibbles_to_symbols(training)
    sync = sync_symbols(word)
    sx = np.concatenate([dx, sync, channel.qpsk(data)])
    sy = np.concatenate([dy, sync, channel.qpsk(data)])
    theta = channel.phases(len(sx), draw)
    z = eq_channel.NOMINAL * np.stack([sx, sy]) * np.exp(1j * theta)
    sigma = eq_channel.NOMINAL / np.sqrt(10 ** (SNR_DB / 10))
    x = draw.linear(z) + sigma * channel.rng.normal(size=(4, len(sx)))
    return eq_channel.quantize(x), np.stack([sx, sy]), draw


class EqSetup:
    """equalizer accesses from cycle 0: settings and training bank 0 first, final reads later"""

    def __init__(self, p_eq, rng):
        self.p_eq = p_eq
        self.apb = []
        self.cycle = 0
        self.access(0, EQ_ADDR["ID"])
        self.access(0, EQ_ADDR["PARAMS"])
        self.access(1, EQ_ADDR["TRAIN"], T | (EQ_M << 16))
        self.access(1, EQ_ADDR["AMP"], AMP)
        self.access(1, EQ_ADDR["LAMBDA"], LAMBDA)
        self.access(1, EQ_ADDR["THR"], EQ_THR)
        self.access(1, EQ_ADDR["BANK"], 0)
        self.training = eq_channel.training_nibbles(rng, p_eq.t_max)
        for word in range(p_eq.train_words):
            value = sum(int(self.training[8 * word + s]) << (4 * s) for s in range(8))
            self.access(1, EQ_ADDR["TRAIN_MEM"] + 4 * word, value)
        self.access(0, EQ_ADDR["TRAIN"])
        self.first_start = self.cycle + 2

    def access(self, write, addr, data=0):
        self.apb.append(eqmodel.Access(self.cycle, int(write), addr, data & 0xFFFFFFFF))
        self.cycle += 2

    def final_reads(self, last_start):
        """counters and STATUS once every set is chosen"""
        self.cycle = max(self.cycle, last_start + self.p_eq.eq_delay_limit + 16)
        for index in range(EQ_COUNTERS):
            self.access(0, EQ_ADDR["COUNTERS"] + 4 * index)
        self.access(0, EQ_ADDR["STATUS"])


def solo_cycles(p_eq, p_cr, lanes):
    """burst spacing at which both blocks find their engines idle at every burst"""
    solo = T // lanes + p_eq.eligible_lat + p_eq.acq_cycles(T, EQ_M) + 2
    return max(solo, p_cr.job_cycles(N, CR_M) + 16)


def build(seed, lanes, out):
    p_eq = EqParams(lanes=lanes)
    p_cr = Params(lanes=lanes)
    assert p_cr.lanes == lanes and p_eq.beat_w == p_cr.beat_w and p_eq.tuser_in_w == p_cr.tuser_in_w
    channel = eq_channel.Channel(seed, "chain")
    rng = channel.rng
    eq = EqSetup(p_eq, rng)
    training = eq.training

    # bursts one acquisition apart, offsets spread over the range and shuffled
    word = random_word(rng)
    offsets = rng.permutation([rng.uniform(-OFFSET_MAX + k * 2 * OFFSET_MAX / BURSTS,
                                           -OFFSET_MAX + (k + 1) * 2 * OFFSET_MAX / BURSTS)
                               for k in range(BURSTS)])
    sources = rng.permutation(SOURCES)
    solo = solo_cycles(p_eq, p_cr, lanes)
    stim = eqmodel.Stim.idle(1)
    truth = []
    start = eq.first_start
    for index in range(BURSTS):
        data = int(rng.integers(384, 1024))
        x, sent, draw = make_burst(channel, training[:T], word, data, offsets[index])
        count = x.shape[1]
        beats = -(-count // lanes)
        for beat in range(beats):
            samples = rng.integers(-512, 512, (4, lanes))
            chunk = x[:, beat * lanes:(beat + 1) * lanes]
            samples[:, :chunk.shape[1]] = chunk
            last = beat == beats - 1
            lanes_field = 0
            if last:
                lanes_field = chunk.shape[1] if chunk.shape[1] < lanes else int(rng.choice([0, lanes]))
            stim.beat(start + beat, samples, start=beat == 0, src=int(sources[index]), last=last,
                      lanes=lanes_field)
        truth.append(dict(src=int(sources[index]), count=count, sent=sent, step=draw.step(),
                          offset=draw.offset, start=start))
        start += max(solo, beats + 3) + int(rng.integers(0, 24))

    eq.final_reads(start)
    eq_model = eqmodel.write_vectors(p_eq, stim, eq.apb, os.path.join(out, "eq"))
    header = f"chain seed {seed}: {BURSTS} bursts at {SNR_DB} dB, T {T}, N {N}, S {SYNC_OFFSET}"
    report = carrier_recovery(seed, p_eq, p_cr, eq_model, truth, word, out, header)
    print("\n".join(report))


def carrier_recovery(seed, p_eq, p_cr, eq_model, truth, word, out, header, cycles_min=0):
    """the carrier recovery's vectors from the equalizer model's output, cycles.txt, summary.txt;
    truth holds per burst src, count, sent, step, offset and start (its first equalizer input
    cycle)"""
    lanes = p_cr.lanes

    # carrier recovery input: the equalizer's expected output, cycle for cycle
    sc = Scenario(p_cr, seed, "chain")
    sc.reset(RESET_CYCLES)
    beats_at = {cycle: (last, user, data) for cycle, last, user, data in eq_model.out}
    last_in = max(beats_at)
    for cycle in range(last_in + 1):
        if cycle in beats_at:
            last, user, data = beats_at[cycle]
            sc.beat_store.append(unhex(data, lanes))
            sc.cycle(tvalid=1, tlast=last, tuser=user, ref=len(sc.beat_store) - 1)
        else:
            sc.cycle()

    # carrier recovery set-up and final reads, in the testbench's cycles
    cr_ops = []

    def cr_access(at, write, addr, data=0):
        op = sc.write(at + RESET_CYCLES, addr, data) if write else sc.read(at + RESET_CYCLES, addr)
        cr_ops.append(op)
        return at + 2

    at = 0
    at = cr_access(at, 0, CR_ADDR["ID"])
    at = cr_access(at, 1, CR_ADDR["EST_CFG"], N | (CR_M << 16))
    at = cr_access(at, 1, CR_ADDR["QUAL_THR"], QUAL_THR)
    at = cr_access(at, 1, CR_ADDR["CPE_CFG"], CPE_L)
    for k in range(4):
        at = cr_access(at, 1, CR_ADDR[f"SYNC_WORD{k}"], (word >> (32 * k)) & 0xFFFFFFFF)
    at = cr_access(at, 1, CR_ADDR["SYNC_CFG"], SYNC_OFFSET | (SYNC_THR << 8))
    at = cr_access(at, 0, CR_ADDR["SYNC_CFG"])
    hold = (SYNC_OFFSET + 1) * p_cr.sync_span // lanes
    outputs_end = max(t["start"] + p_eq.eq_latency + p_cr.delay_beats + hold + 48 + -(-t["count"] // lanes)
                      for t in truth)
    at = outputs_end + 16
    for name in COUNTER_NAMES:
        at = cr_access(at, 0, CR_ADDR[name])
    at = cr_access(at, 0, CR_ADDR["STATUS"])
    for k in range(8):
        at = cr_access(at, 0, CR_ADDR[f"TBL_VALID{k}"])
    # a source table access may wait, so these leave room for it
    for src in SOURCES:
        at = cr_access(at, 0, CR_ADDR["SRC_TABLE"] + 4 * src) + 2
    sc.until(at + RESET_CYCLES + 16)
    cr_model = Model(p_cr, sc).run()

    # carrier recovery files
    cr_dir = os.path.join(out, "cr")
    os.makedirs(cr_dir, exist_ok=True)
    with open(os.path.join(cr_dir, "apb.txt"), "w") as handle:
        for op in cr_ops:
            if op.done != op.cycle + 1:
                raise RuntimeError(f"access at {op.cycle} does not start in its cycle")
            expected = "x" if op.kind == "W" or op.expected is None else f"{op.expected:08x}"
            handle.write(f"{op.cycle - RESET_CYCLES} {int(op.kind == 'W')} {op.addr:03x} "
                         f"{op.data:08x} {op.pslverr} {expected}\n")

    bursts = [b for b in cr_model.bursts]
    if len(bursts) != len(truth) or [b.src for b in bursts] != [t["src"] for t in truth]:
        raise RuntimeError("the carrier recovery model does not see the bursts that were sent")
    user_digits = p_cr.tuser_out_w // 4
    lines, burst_lines, figures = [], [], []
    for burst, t in zip(bursts, truth):
        if burst.symbols != t["count"]:
            raise RuntimeError(f"burst of src {t['src']} has {burst.symbols} symbols at the carrier "
                               f"recovery, {t['count']} sent")
        beats = cr_model.burst_beats(burst)
        data = beats_hex(np.stack([b[2] for b in beats]))
        sent = beats_hex(sent_beats(lanes, t["sent"], t["count"], 64 * SYNC_OFFSET + p_cr.sync_span))
        for (last, user, _), text, scored in zip(beats, data, sent):
            lines.append(f"{last} {user:0{user_digits}x} {text} {scored}")
        t0 = burst.t0 - RESET_CYCLES
        limit = t0 + p_cr.delay_beats + hold + 48
        true_step = t["step"] * 2.0 ** 32
        burst_lines.append(f"{burst.seq} {burst.src} {t0} {limit} {true_step:.3f}")

        # the model's own figures, which the RTL must reproduce
        first = 64 * SYNC_OFFSET + p_cr.sync_span
        wrong = 0
        for pol in range(2):
            got_i = burst.corrected[2 * pol][first:t["count"]]
            got_q = burst.corrected[2 * pol + 1][first:t["count"]]
            sent_pol = t["sent"][pol, first:t["count"]]
            wrong += int(np.sum(((got_i < 0) != (sent_pol.real < 0)) |
                                ((got_q < 0) != (sent_pol.imag < 0))))
        est_mhz = burst.est / 2.0 ** 32 * p_cr.baud / 1e6
        error = est_mhz - t["offset"] / 1e6
        figures.append((burst, t, est_mhz, error, wrong, 2 * (t["count"] - first)))
    with open(os.path.join(cr_dir, "exp_out.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(cr_dir, "bursts.txt"), "w") as handle:
        handle.write("\n".join(burst_lines) + "\n")

    run = max(eq_model.cycle_count(), at + 16, outputs_end + 16, cycles_min)
    with open(os.path.join(out, "cycles.txt"), "w") as handle:
        handle.write(f"{run}\n")

    report = [f"{header}, {run} cycles"]
    for burst, t, est_mhz, error, wrong, scored in figures:
        eq_burst = next(b for b in eq_model.bursts if b.t0 == t["start"])
        report.append(f"model seq {burst.seq} src {burst.src}: equalizer {eqmodel.KIND_NAMES[eq_burst.kind]} "
                      f"quality {eq_burst.quality}, offset {t['offset'] / 1e6:9.3f} MHz, estimate "
                      f"{est_mhz:9.3f} MHz, error {error:8.3f} MHz, reason {burst.reason}, sync "
                      f"{burst.decisions}, symbol errors {wrong} of {scored}")
    estimated = [f[3] for f in figures if f[0].estimated]
    if estimated:
        report.append(f"model estimate error rms {np.sqrt(np.mean(np.square(estimated))):.3f} MHz over "
                      f"{len(estimated)} estimated bursts")
    report.append(f"model symbol errors after sync {sum(f[4] for f in figures)} of "
                  f"{sum(f[5] for f in figures)} symbols")
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    return report


def main():
    parser = argparse.ArgumentParser(description="Vectors of the equalizer and carrier recovery chain.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    build(args.seed, args.lanes, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
