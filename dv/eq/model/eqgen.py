#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import eqmodel  # noqa: E402
import eqref  # noqa: E402
from channel import BAUD, Channel, training_nibbles  # noqa: E402
from eqmodel import Access, Stim  # noqa: E402
from eqparams import EqParams  # noqa: E402

ADDR_ID = 0x000
ADDR_PARAMS = 0x004
ADDR_TRAIN = 0x008
ADDR_AMP = 0x00C
ADDR_LAMBDA = 0x010
ADDR_THR = 0x014
ADDR_BANK = 0x018
ADDR_STATUS = 0x020
ADDR_IRQ_EN = 0x024
ADDR_TBL_CMD = 0x080
ADDR_TBL_STATUS = 0x084
ADDR_COUNTERS = 0x100
ADDR_WINDOW = 0x400
ADDR_TRAIN_MEM = 0x800
OP_READ, OP_WRITE, OP_INVAL = 1, 2, 3
COUNTER_COUNT = 8

# reads further than this from every event of their register are checked exactly
QUIET = eqmodel.EVENT_WINDOW + 2


class Scenario:
    def __init__(self, p, seed, case):
        self.p = p
        self.case = case
        self.channel = Channel(seed, case)
        self.rng = self.channel.rng
        self.stim = Stim.idle(1)
        self.apb = []
        self.free_apb = 0
        self.banks = [None, None]
        self.t = p.t_reset
        self.m = p.eq_m_reset
        self.starts = []
        self.resets = []
        self.truth = {}

    # derived timing
    def tb(self, t=None):
        return (t or self.t) // self.p.lanes

    def acq(self, t=None, m=None):
        return self.p.acq_cycles(t or self.t, m or self.m)

    def solo(self, t=None, m=None):
        """spacing of first beats that leaves the engine idle at every burst"""
        return self.tb(t) + self.p.eligible_lat + self.acq(t, m) + 2

    def done(self):
        """a cycle after which every burst so far has its set chosen"""
        last = max(self.starts, default=0)
        return max(len(self.stim), last + self.p.eq_delay_limit + QUIET)

    # apb
    def access(self, cycle, write, addr, data=0, exact=False):
        start = max(cycle, self.free_apb)
        if exact and start != cycle:
            raise ValueError(f"{self.case}: access at {cycle} cannot start before {start}")
        self.apb.append(Access(start, int(write), addr, data & 0xFFFFFFFF))
        self.free_apb = start + (8 if write and addr == ADDR_TBL_CMD else 2)
        return self.free_apb

    def write(self, cycle, addr, data, exact=False):
        return self.access(cycle, 1, addr, data, exact)

    def read(self, cycle, addr, exact=False):
        return self.access(cycle, 0, addr, 0, exact)

    def set_train(self, cycle, t, m):
        self.t, self.m = t, m
        return self.write(cycle, ADDR_TRAIN, t | (m << 16))

    def write_bank(self, cycle, bank, nibbles=None):
        p = self.p
        if nibbles is None:
            nibbles = training_nibbles(self.rng, p.t_max)
        for word in range(p.train_words):
            value = 0
            for s in range(8):
                value |= int(nibbles[8 * word + s]) << (4 * s)
            cycle = self.write(cycle, ADDR_TRAIN_MEM + 0x200 * bank + 4 * word, value)
        self.banks[bank] = np.asarray(nibbles)
        return cycle

    def table(self, cycle, op, src):
        return self.write(cycle, ADDR_TBL_CMD, (op << 8) | src)

    def final_reads(self, cycle=None):
        cycle = self.done() if cycle is None else cycle
        for index in range(COUNTER_COUNT):
            cycle = self.read(cycle, ADDR_COUNTERS + 4 * index)
        cycle = self.read(cycle, ADDR_STATUS)
        return self.read(cycle, ADDR_TBL_STATUS)

    # stimulus
    def lanes_field(self, count):
        p = self.p
        if count < p.lanes:
            return count
        # a full last beat may say so with 0 or with any count over LANES
        choices = [p.lanes, 0] + ([p.lanes + 1, (1 << p.lane_cnt_w) - 1]
                                  if (1 << p.lane_cnt_w) - 1 > p.lanes else [])
        return int(self.rng.choice(choices))

    def burst(self, cycle, x, src, noisy_fields=False):
        """places a burst of samples x (4, N) from cycle on, returns the cycle after its last beat"""
        p = self.p
        x = np.asarray(x, dtype=np.int64)
        count = x.shape[1]
        beats = -(-count // p.lanes)
        for index in range(beats):
            # lanes past the count carry values the block must ignore
            samples = self.rng.integers(-512, 512, (4, p.lanes))
            chunk = x[:, index * p.lanes:(index + 1) * p.lanes]
            samples[:, :chunk.shape[1]] = chunk
            last = index == beats - 1
            lanes = self.lanes_field(chunk.shape[1]) if last else 0
            beat_src = src
            if index > 0 and noisy_fields:
                beat_src = int(self.rng.integers(0, 256))
                if not last:
                    lanes = int(self.rng.integers(0, 1 << p.lane_cnt_w))
            self.stim.beat(cycle + index, samples, start=index == 0, src=beat_src, last=last,
                           lanes=lanes)
        self.starts.append(cycle)
        return cycle + beats

    def trained(self, payload, bank=0, snr=20.0, t=None, **options):
        t = t or self.t
        x, _ = self.channel.burst(self.banks[bank][:t], payload, snr_db=snr, **options)
        return x

    def noise(self, count, sigma=128.0):
        return self.channel.noise(count, sigma)

    def zeros(self, count):
        return self.channel.zeros(count)

    def random_samples(self, count):
        return self.rng.integers(-300, 300, (4, count))

    def payload(self, low=256, high=768):
        return int(self.rng.integers(low, high))

    def reset(self, cycle, length):
        end = cycle + length
        if end > len(self.stim):
            self.stim.extend(end - len(self.stim))
        for k in range(cycle, end):
            self.stim.rst_n[k] = 0
        self.resets.append((cycle, end))
        return end

    def prologue(self, banks=(0,)):
        cycle = 0
        for bank in banks:
            cycle = self.write_bank(cycle, bank)
        return cycle + 2

    def boundary(self, first_c, first_length, second_length, low, high):
        """smallest distance d in [low, high) at which a burst d cycles after a burst that found
        the engine idle still gets its job, from the model's schedule"""
        p = self.p
        for distance in range(low, high):
            plan = eqmodel.schedule(p, [
                {"c": 0, "t": self.t, "m": self.m, "length": first_length,
                 "last": -(-first_length // p.lanes) - 1},
                {"c": distance, "t": self.t, "m": self.m, "length": second_length,
                 "last": distance + -(-second_length // p.lanes) - 1}])
            if plan[1]["start"] is not None:
                return distance
        raise ValueError(f"{self.case}: no boundary between {low} and {high}")

    def write_out(self, out_dir):
        self.apb.sort(key=lambda a: a.cycle)
        model = eqmodel.write_vectors(self.p, self.stim, self.apb, out_dir)
        return model


# cases

def case_smoke(s):
    p = s.p
    cycle = s.prologue()
    for src in (3, 7, 3, 200):
        s.burst(cycle, s.trained(s.payload()), src)
        cycle += s.solo()
    s.final_reads()


def case_throughput(s):
    p = s.p
    cycle = s.prologue()
    for index in range(14):
        kind = index % 3
        if kind == 0:
            x = s.trained(s.payload(p.lanes, 4 * p.lanes))
        elif kind == 1:
            x = s.random_samples(int(s.rng.integers(1, 3 * p.lanes)))
        else:
            x = s.trained(0)[:, :int(s.rng.integers(1, s.t))]
        cycle = s.burst(cycle, x, int(s.rng.integers(0, 4))) + 2
    s.final_reads()


def case_short_bursts(s):
    p = s.p
    cycle = s.prologue()
    t, half = s.t, p.half
    lengths = [1, p.lanes - 1, p.lanes, p.lanes + 1, t - p.lanes, t - 1]
    lengths += [t + extra for extra in range(half)] + [t + half, t + half + 1]
    for index, length in enumerate(lengths):
        x = s.trained(max(0, length - t))[:, :length]
        s.burst(cycle, x, 10 + index % 3)
        cycle += s.solo() if length >= t else -(-length // p.lanes) + 3
    s.final_reads()


def case_partial_b2b(s):
    p = s.p
    cycle = s.prologue()
    for lanes in (1, p.lanes // 2, p.lanes - 1):
        first = s.trained(s.payload() // p.lanes * p.lanes + lanes)
        cycle = s.burst(cycle, first, 40)
        second = s.trained(p.lanes + lanes)
        after = s.burst(cycle, second, 41)
        s.burst(after, s.random_samples(lanes), 42)
        cycle = after + s.solo()

    # short bursts back to back, each three beats with a partial last beat
    for index in range(6):
        cycle = s.burst(cycle, s.random_samples(2 * p.lanes + 1 + index), 43 + index % 2)
    s.final_reads(cycle + p.eq_latency + QUIET)


def case_framing(s):
    p = s.p
    L = p.lanes
    cycle = s.prologue()

    # start inside an open burst truncates it
    s.burst(cycle, s.trained(4 * L), 50, noisy_fields=True)
    cycle = s.burst(cycle + 5, s.trained(3 * L), 51) + 2

    # starts one and two cycles after an accepted start are discarded up to their tlast
    s.burst(cycle, s.random_samples(L), 52)
    s.burst(cycle + 1, s.random_samples(2 * L), 53)
    cycle += 6
    s.burst(cycle, s.random_samples(3 * L), 54)
    s.burst(cycle + 2, s.random_samples(3 * L), 55)

    # an idle cycle does not end a discard
    cycle += 10
    s.burst(cycle, s.random_samples(L), 56)
    s.burst(cycle + 2, s.random_samples(4 * L), 57)
    for k in range(cycle + 4, cycle + 6):
        s.stim.valid[k] = 0
        s.stim.beats[k] = None
    s.stim.valid[cycle + 5] = 1
    s.stim.beats[cycle + 5] = s.random_samples(L)

    # beats with no open burst
    cycle += 12
    for k in range(3):
        s.stim.beat(cycle + 2 * k, s.random_samples(L), src=58)
    s.stim.beat(cycle + 6, s.random_samples(L), src=58, last=1, lanes=3)

    # an idle cycle inside a burst ends it, and the beats after it are beats with no burst
    cycle += 10
    s.burst(cycle, s.trained(6 * L), 59)
    s.stim.valid[cycle + 3] = 0
    s.stim.beats[cycle + 3] = None
    cycle += s.tb() + 8

    # a start two cycles after an accepted start truncates the open burst and is discarded
    s.burst(cycle, s.random_samples(4 * L), 60)
    s.burst(cycle + 2, s.random_samples(2 * L), 61)
    cycle += 8

    # a truncated training burst still gets a job with the symbols it holds
    s.burst(cycle, s.trained(4 * L), 62)
    s.burst(cycle + s.tb() + 2, s.trained(2 * L), 63)
    s.final_reads()


def case_busy_deadline(s):
    p = s.p
    cycle = s.prologue()
    first_length = s.t + 2 * p.lanes
    second_length = s.t + p.lanes
    first_beats = -(-first_length // p.lanes)
    edge = s.boundary(0, first_length, second_length, first_beats + 1, 4 * s.solo())
    group = p.eq_delay_limit + 2 * s.acq() + 40

    # the waiting job on both sides of its deadline
    for distance in (edge - 1, edge, edge + 1):
        s.burst(cycle, s.trained(first_length - s.t), 70)
        s.burst(cycle + distance, s.trained(second_length - s.t), 71)
        cycle += group

    # the slot of a dropped job takes a burst from the cycle after the drop on
    second_beats = -(-second_length // p.lanes)
    early = edge - 2
    plan = eqmodel.schedule(p, [
        {"c": 0, "t": s.t, "m": s.m, "length": first_length, "last": first_beats - 1},
        {"c": early, "t": s.t, "m": s.m, "length": second_length,
         "last": early + second_beats - 1}])
    drop = plan[1]["drop"]
    for third in (drop, drop + 1):
        s.burst(cycle, s.trained(first_length - s.t), 72)
        s.burst(cycle + early, s.trained(second_length - s.t), 73)
        s.burst(cycle + max(third, early + second_beats + 3), s.trained(p.lanes), 74)
        cycle += group

    # a burst that finds both slots taken is not admitted
    s.burst(cycle, s.trained(first_length - s.t), 75)
    s.burst(cycle + first_beats + 1, s.trained(second_length - s.t), 76)
    s.burst(cycle + first_beats + second_beats + 4, s.trained(p.lanes), 77)
    s.final_reads()


def case_fallback(s):
    p = s.p
    cycle = s.prologue()
    length = s.t + 2 * p.lanes
    bursts = [("trained", 80), ("noise", 80), ("zeros", 80), ("noise", 81), ("zeros", 81),
              ("quiet", 80), ("short", 80), ("short", 82)]
    for kind, src in bursts:
        if kind == "trained":
            x = s.trained(length - s.t)
        elif kind == "noise":
            x = s.noise(length)
        elif kind == "quiet":
            x = s.noise(length, 8.0)
        elif kind == "zeros":
            x = s.zeros(length)
        else:
            x = s.noise(p.lanes)
        s.burst(cycle, x, src)
        cycle += s.solo()
    s.final_reads()


def case_stored_reuse(s):
    p = s.p
    cycle = s.prologue()
    length = s.t + 3 * p.lanes
    s.burst(cycle, s.trained(length - s.t), 90)
    cycle += s.solo()

    # the waiting burst of the same source is dropped and takes the stored set
    edge = s.boundary(0, length, length, -(-length // p.lanes) + 1, 4 * s.solo())
    s.burst(cycle, s.trained(length - s.t), 91)
    s.burst(cycle + edge - 1, s.trained(length - s.t), 90)
    cycle += p.eq_delay_limit + 2 * s.acq() + 40

    # read the entry back through the window
    cycle = s.table(cycle, OP_READ, 90)
    for word in range(p.tap_words):
        cycle = s.read(cycle, ADDR_WINDOW + 4 * word)
    cycle = s.read(cycle, ADDR_TBL_STATUS)
    s.burst(cycle, s.noise(length), 90)
    cycle += s.solo()

    # a new solved set replaces the entry
    s.burst(cycle, s.trained(length - s.t), 90)
    cycle += s.solo()
    s.burst(cycle, s.zeros(length), 90)
    cycle += s.solo()
    s.burst(cycle, s.noise(p.lanes), 90)
    s.final_reads()


def custom_set(s):
    p = s.p
    taps = np.zeros((4, 4, p.ntaps), dtype=np.int64)
    for c in range(4):
        taps[c, c, p.half] = int(s.rng.integers(200, 700))
        taps[c] += s.rng.integers(-40, 40, (4, p.ntaps))
    flat = [int(taps[c, a, n]) for c in range(4) for a in range(4) for n in range(p.ntaps)]
    return eqmodel.set_to_words(p, flat)


def case_apb_table(s):
    p = s.p
    cycle = s.prologue()
    length = s.t + 2 * p.lanes

    # a set written through the window while other sources pass
    first = cycle
    for index in range(4):
        s.burst(first + index * s.solo(), s.trained(length - s.t), 100 + index)
    for word, value in enumerate(custom_set(s)):
        cycle = s.write(cycle, ADDR_WINDOW + 4 * word, value)
    cycle = s.table(cycle, OP_WRITE, 110)
    cycle = s.table(cycle, OP_READ, 111)
    cycle = s.read(cycle, ADDR_TBL_STATUS)
    for word in range(p.tap_words):
        cycle = s.read(cycle, ADDR_WINDOW + 4 * word)
    stored = first + 4 * s.solo()
    s.burst(stored, s.noise(length), 110)

    # read a learned entry, invalidate the written one
    cycle = stored + p.eq_delay_limit + QUIET
    cycle = s.table(cycle, OP_READ, 101)
    cycle = s.read(cycle, ADDR_TBL_STATUS)
    for word in range(p.tap_words):
        cycle = s.read(cycle, ADDR_WINDOW + 4 * word)
    cycle = s.table(cycle, OP_INVAL, 110)
    cycle = s.table(cycle, OP_READ, 110)
    cycle = s.read(cycle, ADDR_TBL_STATUS)
    cycle = s.read(cycle, ADDR_WINDOW)
    last = cycle + 2
    s.burst(last, s.noise(length), 110)
    s.burst(last + s.solo(), s.zeros(length), 101)

    # commands on other entries around a set choice
    choice = last + p.eq_delay_limit
    for index in range(4):
        s.table(choice - 12 + 8 * index, OP_READ, 120 + index)
    s.final_reads()


def case_bank_switch(s):
    p = s.p
    cycle = s.prologue(banks=(0, 1))
    length = s.t + 2 * p.lanes
    s.burst(cycle, s.trained(length - s.t, bank=0), 130)
    cycle += s.solo()

    # a switch that completes in cycle a is seen from a first beat in a + 1 on
    for lag in (0, 1):
        setup = max(cycle, s.free_apb)
        s.write(setup, ADDR_BANK, 1, exact=True)
        s.burst(setup + 1 + lag, s.trained(length - s.t, bank=lag), 131 + lag)
        cycle = setup + 1 + lag + s.solo()
        s.write(cycle - 10, ADDR_BANK, 0)

    # bank 0 rewritten while the job of a burst trained on it runs
    old = s.banks[0].copy()
    s.burst(cycle, s.trained(length - s.t, bank=0), 133)
    s.write_bank(cycle + 2, 0)
    cycle = max(cycle + s.solo(), s.free_apb + 2)
    s.burst(cycle, s.trained(length - s.t, bank=0), 134)
    cycle += s.solo()
    s.burst(cycle, s.channel.burst(old[:s.t], length - s.t, snr_db=20.0)[0], 135)
    s.final_reads()


def case_pol_swap(s):
    cycle = s.prologue()
    for index in range(4):
        s.burst(cycle, s.trained(s.payload(), swap=True), 140 + index)
        cycle += s.solo()
    s.final_reads()


def case_offsets(s):
    cycle = s.prologue()
    edge = 0.49 * BAUD
    for offset in (3e9, -3e9, 3.84e9, -3.84e9, edge, -edge):
        s.burst(cycle, s.trained(s.payload(), offset=offset), 150)
        cycle += s.solo()
    s.final_reads()


def case_clipped(s):
    cycle = s.prologue()
    for gain in (4.0, 2.0, 1.5, 8.0):
        s.burst(cycle, s.trained(s.payload(), gain=gain), 160)
        cycle += s.solo()
    s.final_reads()


def case_reset_mid(s):
    p = s.p
    cycle = s.prologue()
    length = s.t + 4 * p.lanes
    s.burst(cycle, s.trained(length - s.t), 170)
    cycle += s.solo()
    s.burst(cycle, s.trained(length - s.t), 171)

    # reset while the next burst is at the input and the earlier ones are inside
    second = cycle + s.tb() + 6
    s.burst(second, s.trained(length - s.t), 172)
    low = second + 3
    high = s.reset(low, 3)
    for k in range(low, high):
        s.stim.valid[k] = 0
        s.stim.beats[k] = None

    # an access and a burst in the first cycle after reset
    s.free_apb = high
    s.write(high, ADDR_IRQ_EN, 0x7F, exact=True)
    s.burst(high, s.trained(length - s.t), 173)
    cycle = high + s.solo()
    s.burst(cycle, s.noise(length), 171)

    # reset while outputs leave
    out = cycle + p.eq_latency + 2
    s.burst(cycle + s.solo(), s.trained(length - s.t), 174)
    s.reset(out, 2)
    s.free_apb = out + 2
    s.read(out + 2, ADDR_STATUS, exact=True)
    s.burst(out + 2, s.trained(length - s.t), 175)
    s.final_reads(out + 2 + p.eq_delay_limit + QUIET)


# one-cycle resets: T = 64 and M = 1, a six-beat burst solved on its first beat and a burst
# in the first cycle after the reset

PULSE_T, PULSE_M = 64, 1


def case_reset_pulse(s):
    p = s.p
    cycle = s.set_train(s.prologue(), PULSE_T, PULSE_M)
    first = cycle + 2
    s.burst(first, s.trained(6 * p.lanes - s.t), 210)
    high = s.reset(first + p.eq_latency, 1)
    s.t, s.m = p.t_reset, p.eq_m_reset
    s.burst(high, s.trained(5 * p.lanes - PULSE_T, t=PULSE_T), 210)
    cycle = s.final_reads()
    s.read(cycle, ADDR_TRAIN)


def pulse_episode(s, cycle, offset, second_beats, fresh):
    """TRAIN at 64 and 1, a stray beat, a six-beat burst and a reset of one cycle at offset from
    the cycle its first beat leaves; returns the cycle after the episode"""
    p = s.p

    # the filter's active set is cleared by reset, so a fresh episode's burst finds it cleared
    # and the other kind finds the set of the burst before it
    if fresh:
        cycle = s.reset(cycle, 2) + 1
        s.free_apb = cycle
    cycle = s.set_train(cycle, PULSE_T, PULSE_M)
    cycle = s.write(cycle, ADDR_IRQ_EN, 0x7F)

    # the stray beat sets FRAMING, so o_irq is high when the reset comes
    s.stim.beat(cycle, s.random_samples(p.lanes), src=211)
    first = cycle + 4
    s.burst(first, s.trained(6 * p.lanes - s.t), 212)
    high = s.reset(first + p.eq_latency + offset, 1)
    s.t, s.m = p.t_reset, p.eq_m_reset

    # the burst and an access in the first cycle after the reset
    s.free_apb = high
    s.read(high, ADDR_TRAIN, exact=True)
    if second_beats * p.lanes >= p.t_reset + p.half:
        x = s.trained(second_beats * p.lanes - p.t_reset)
    else:
        x = s.trained(second_beats * p.lanes - PULSE_T, t=PULSE_T)
    s.burst(high, x, 212)
    cycle = high + p.eq_delay_limit + QUIET
    cycle = s.read(cycle, ADDR_IRQ_EN)
    cycle = s.final_reads(cycle)
    return max(cycle, high + p.eq_latency + second_beats) + 4


def case_reset_sweep(s):
    p = s.p
    cycle = s.prologue()
    beats = 6
    trained_beats = -(-(p.t_reset + p.half) // p.lanes)
    for fresh, second_beats in ((True, 5), (False, 5), (True, trained_beats)):
        for offset in range(-10, beats + 10):
            cycle = pulse_episode(s, cycle, offset, second_beats, fresh)


# resets across a trained burst's training and job: a trained burst, a short one and a second
# trained one waiting behind it, a reset at offset from the first one's first beat, then the
# same three from the first cycle after the reset

def job_group(s, cycle, src):
    p = s.p
    beats = s.tb() + 1
    s.burst(cycle, s.trained(beats * p.lanes - s.t), src)

    # the second trained burst takes the short one's slot in the first cycle it is free
    end = s.burst(cycle + beats + 2, s.trained(0)[:, :3 * p.lanes], src + 1)
    s.burst(end + 2, s.trained(beats * p.lanes - s.t), src + 2)


def job_episode(s, cycle, offset, length):
    p = s.p
    job_group(s, cycle, 220)
    low = cycle + offset
    high = s.reset(low, length)

    # keep the beats inside the reset, which the block ignores, and clear the rest for the next group
    for k in range(high, len(s.stim)):
        s.stim.valid[k] = s.stim.start[k] = s.stim.last[k] = 0
        s.stim.src[k] = s.stim.lanes[k] = 0
        s.stim.beats[k] = None

    job_group(s, high, 220)
    return high + p.eq_latency + s.tb() + 5


def case_reset_job_sweep(s):
    p = s.p
    cycle = s.prologue()
    eligible = s.tb() + 3
    for offset in range(p.eq_delay_limit + 3):
        cycle = job_episode(s, cycle, offset, 1)
    for offset in (0, eligible, eligible + s.acq(), p.eq_delay_limit):
        cycle = job_episode(s, cycle, offset, 2)
    s.final_reads(cycle)


def case_one_beat_train(s):
    p = s.p
    cycle = s.prologue()
    length = s.t + 2 * p.lanes
    cycle = s.burst(cycle, s.trained(length - s.t), 180)
    for index in range(40):
        s.burst(cycle, s.random_samples(int(s.rng.integers(1, p.lanes + 1))), 180 + index % 4)
        cycle += 3
    s.final_reads()


def case_apb_regs(s):
    p = s.p
    cycle = 0
    for addr in (ADDR_ID, ADDR_PARAMS, ADDR_TRAIN, ADDR_AMP, ADDR_LAMBDA, ADDR_THR, ADDR_BANK,
                 ADDR_STATUS, ADDR_IRQ_EN, ADDR_TBL_CMD, ADDR_TBL_STATUS):
        cycle = s.read(cycle, addr)
    t_top, m_top = p.t_max, p.m_max
    trials = [
        (ADDR_TRAIN, 64 | (1 << 16)), (ADDR_TRAIN, t_top | (m_top << 16)), (ADDR_TRAIN, 0),
        (ADDR_TRAIN, 100 | (4 << 16)), (ADDR_TRAIN, (t_top + 64) | (4 << 16)),
        (ADDR_TRAIN, 128 | (0 << 16)), (ADDR_TRAIN, 128 | ((m_top + 1) << 16)),
        (ADDR_TRAIN, 128 | (2 << 16) | (1 << 21)),
        (ADDR_AMP, 1), (ADDR_AMP, 255), (ADDR_AMP, 0), (ADDR_AMP, 256),
        (ADDR_LAMBDA, 0), (ADDR_LAMBDA, (1 << 20) - 1), (ADDR_LAMBDA, 1 << 20),
        (ADDR_THR, 0), (ADDR_THR, 0xFFFF), (ADDR_THR, 0x10000),
        (ADDR_BANK, 1), (ADDR_BANK, 0), (ADDR_BANK, 2),
        (ADDR_STATUS, 0x7F), (ADDR_STATUS, 0x80),
        (ADDR_IRQ_EN, 0x55), (ADDR_IRQ_EN, 0x80), (ADDR_IRQ_EN, 0),
        (ADDR_TBL_CMD, 0x000), (ADDR_TBL_CMD, 0x405), (ADDR_TBL_CMD, (OP_READ << 8) | 7),
        (ADDR_ID, 0), (ADDR_PARAMS, 0), (ADDR_TBL_STATUS, 1), (ADDR_COUNTERS, 0),
        (ADDR_COUNTERS + 0x1C, 0), (0x01C, 1), (0x028, 1), (0x120, 1), (0x3FC, 1),
        (ADDR_WINDOW + 4 * p.tap_words, 1), (ADDR_TRAIN_MEM + 4 * p.train_words, 1),
        (0xC00, 1), (0x00A, 1),
    ]
    for addr, value in trials:
        cycle = s.write(cycle, addr, value)
        cycle = s.read(cycle, addr & ~3)
    for addr in (0x01C, 0x028, 0x088, 0x0FC, 0x120, 0x200, 0x3FC, 0xFFC,
                 ADDR_WINDOW + 4 * p.tap_words, ADDR_TRAIN_MEM + 4 * p.train_words,
                 ADDR_TRAIN_MEM + 0x200 + 4 * p.train_words, 0x001, 0x402):
        cycle = s.read(cycle, addr)

    # window and training memory, every word written then read back
    for word in range(p.tap_words):
        cycle = s.write(cycle, ADDR_WINDOW + 4 * word, int(s.rng.integers(0, 1 << 32)))
    for word in range(p.tap_words):
        cycle = s.read(cycle, ADDR_WINDOW + 4 * word)
    cycle = s.write_bank(cycle, 0)
    cycle = s.write_bank(cycle, 1)
    for bank in (0, 1):
        for word in range(p.train_words):
            cycle = s.read(cycle, ADDR_TRAIN_MEM + 0x200 * bank + 4 * word)

    # settings at their limits, each seen by a burst
    cycle = s.set_train(cycle, p.t_min, 1)
    cycle = s.write(cycle, ADDR_LAMBDA, 0)
    length = p.t_max + p.lanes
    s.burst(cycle + 2, s.trained(length - s.t, bank=1), 190)
    cycle += s.solo()
    cycle = s.set_train(cycle, p.t_max, p.m_max)
    cycle = s.write(cycle, ADDR_AMP, 255)
    cycle = s.write(cycle, ADDR_THR, 0xFFFF)
    cycle = s.write(cycle, ADDR_LAMBDA, (1 << 20) - 1)
    s.burst(cycle + 2, s.trained(length - s.t, bank=1), 191)
    cycle += s.solo()
    cycle = s.write(cycle, ADDR_AMP, 1)
    cycle = s.write(cycle, ADDR_THR, 0)
    s.burst(cycle + 2, s.trained(length - s.t, bank=1), 192)
    s.final_reads()


def case_counters_irq(s):
    p = s.p
    s.write(0, ADDR_IRQ_EN, 0x7F)
    cycle = s.prologue()
    length = s.t + 2 * p.lanes

    # one event of each kind, each followed by quiet reads
    def settle(at):
        at = max(at, s.done())
        for index in range(COUNTER_COUNT):
            at = s.read(at, ADDR_COUNTERS + 4 * index)
        return s.read(at, ADDR_STATUS)

    s.burst(cycle, s.trained(length - s.t), 200)
    cycle = settle(cycle)
    s.burst(cycle, s.noise(length), 201)
    cycle = settle(cycle)
    cycle = s.write(cycle, ADDR_STATUS, 0x7F)
    cycle = s.read(cycle + QUIET, ADDR_STATUS)
    s.burst(cycle, s.noise(p.lanes), 200)
    cycle = settle(cycle)
    edge = s.boundary(0, length, length, -(-length // p.lanes) + 1, 4 * s.solo())
    s.burst(cycle, s.trained(length - s.t), 202)
    s.burst(cycle + edge - 1, s.trained(length - s.t), 200)
    cycle = settle(cycle + edge)
    s.stim.beat(cycle, s.random_samples(p.lanes), src=3)
    cycle = settle(cycle + QUIET)
    s.burst(cycle, s.random_samples(4 * p.lanes), 203)
    s.stim.valid[cycle + 2] = 0
    s.stim.beats[cycle + 2] = None
    s.stim.valid[cycle + 3] = 0
    s.stim.beats[cycle + 3] = None
    cycle = settle(cycle + QUIET)

    # clear some bits, mask some
    cycle = s.write(cycle, ADDR_STATUS, 0x05)
    cycle = s.read(cycle + QUIET, ADDR_STATUS)
    cycle = s.write(cycle, ADDR_IRQ_EN, 0x05)
    cycle = s.read(cycle + QUIET, ADDR_STATUS)
    cycle = s.write(cycle, ADDR_IRQ_EN, 0x22)
    cycle = s.read(cycle + QUIET, ADDR_STATUS)
    cycle = s.write(cycle, ADDR_STATUS, 0x7F)
    cycle = s.read(cycle + QUIET, ADDR_STATUS)
    s.burst(cycle, s.zeros(length), 204)
    s.final_reads()


def case_random(s, bursts=20):
    p = s.p
    cycle = s.prologue(banks=(0, 1))
    sources = [1, 2, 3, 250]
    bank = 0
    for index in range(bursts):
        kind = s.rng.choice(["trained", "trained", "trained", "noise", "zeros", "short", "one",
                             "partial", "framing"])
        src = int(s.rng.choice(sources))
        if kind == "trained":
            x = s.trained(s.payload(p.half, 6 * p.lanes), bank=bank,
                          snr=float(s.rng.uniform(10, 30)),
                          swap=bool(s.rng.integers(0, 2)))
        elif kind == "noise":
            x = s.noise(s.t + int(s.rng.integers(0, 4 * p.lanes)))
        elif kind == "zeros":
            x = s.zeros(s.t + int(s.rng.integers(0, 4 * p.lanes)))
        elif kind == "short":
            x = s.trained(0, bank=bank)[:, :int(s.rng.integers(1, s.t))]
        elif kind == "one":
            x = s.random_samples(int(s.rng.integers(1, p.lanes + 1)))
        elif kind == "partial":
            x = s.trained(int(s.rng.integers(0, 3 * p.lanes)), bank=bank)
        else:
            x = s.random_samples(3 * p.lanes)
        end = s.burst(cycle, x, src, noisy_fields=bool(s.rng.integers(0, 2)))
        if kind == "framing":
            s.stim.valid[end - 2] = 0
            s.stim.beats[end - 2] = None
        gap = int(s.rng.choice([2, 3, 40, s.acq() // 2, s.solo(), s.solo(), s.solo()]))
        next_cycle = end + gap

        # settings between bursts, seen from the next first beat on
        if s.rng.random() < 0.3 and s.free_apb <= cycle + 1:
            choice = int(s.rng.integers(0, 5))
            at = cycle + 1
            if choice == 0:
                bank = 1 - bank
                s.write(at, ADDR_BANK, bank)
            elif choice == 1:
                t = int(s.rng.choice([p.t_min, p.t_max, max(p.t_min, p.t_max // 2)]))
                m = int(s.rng.integers(1, p.m_max + 1))
                s.set_train(at, t, m)
            elif choice == 2:
                s.write(at, ADDR_AMP, int(s.rng.integers(64, 200)))
            elif choice == 3:
                s.write(at, ADDR_LAMBDA, int(s.rng.integers(0, 1 << 16)))
            else:
                s.write(at, ADDR_THR, int(s.rng.integers(0x1000, 0xC000)))
            next_cycle = max(next_cycle, s.free_apb)
        cycle = next_cycle
    s.final_reads()


# accuracy: channel bursts far enough apart that each finds the engine idle, with the truth
# that the SNR report needs written beside the vectors

ACC_M = 16
ACC_PAYLOAD = 2048
ACC_BURSTS = 200


def accuracy(s, snr, t=256, bursts=ACC_BURSTS):
    p = s.p
    cycle = s.prologue()
    cycle = s.set_train(cycle, t, ACC_M) + 2
    nibbles = s.banks[0][:t]
    received, carrier, symbols, responses, sigmas = [], [], [], [], []
    sources = np.arange(bursts) % 256
    for index in range(bursts):
        x, truth = s.channel.burst(nibbles, ACC_PAYLOAD, snr_db=snr)
        s.burst(cycle, x, int(sources[index]))
        cycle += s.solo()
        received.append(x.astype(np.int16))
        carrier.append(truth["theta"])
        symbols.append(np.stack([truth["symbols"].real, truth["symbols"].imag], 1).astype(np.int8))
        responses.append(truth["draw"].response())
        sigmas.append(truth["sigma"])
    s.final_reads()
    s.truth = dict(snr=snr, t=t, m=ACC_M, payload=ACC_PAYLOAD, lanes=p.lanes, ntaps=p.ntaps,
                   nibbles=nibbles, received=np.stack(received), theta=np.stack(carrier),
                   symbols=np.stack(symbols), response=np.stack(responses),
                   sigma=np.array(sigmas), sources=sources)


def case_acc_snr8(s):
    accuracy(s, 8.0)


def case_acc_snr12(s):
    accuracy(s, 12.0)


def case_acc_snr16(s):
    accuracy(s, 16.0)


def case_acc_t128(s):
    accuracy(s, 12.0, t=128)


def case_acc_t512(s):
    accuracy(s, 12.0, t=512)


# the short accuracy run of CI: 12 dB at T = 256 like acc_snr12 (make test-long), with 50 bursts
def case_acc_short(s):
    accuracy(s, 12.0, bursts=50)


# measured targets: groups of bursts whose decisions and records the testbench measures

def measured(s, groups, member):
    """makes the vector writer of s also write exp_measure.txt. groups holds (name, t, m,
    checks) and member maps the first beat of each burst to its group."""
    p = s.p
    write_out = s.write_out

    def write_with_measure(out_dir):
        model = write_out(out_dir)
        lines = []
        for name, t, m, checks in groups:
            acq = p.acq_cycles(t, m)
            lines.append(f"group {name} {t} {m} {acq} {p.eligible_lat + acq} {checks}")
        decisions = []
        for burst in model.bursts:
            if not getattr(burst, "chosen", False):
                continue
            group = member[burst.t0]
            lines.append(f"burst {burst.seq} {group} {burst.kind} {burst.reason}")
            if burst.ran:
                plan = burst.plan
                train_last = burst.t0 + burst.cfg["t"] // p.lanes - 1
                idle = int(plan["start"] == plan["eligible"])
                decisions.append((plan["decided"], burst.seq, group, train_last, idle))
        for decided, seq, group, train_last, idle in sorted(decisions):
            lines.append(f"decide {decided} {seq} {group} {train_last} {idle}")
        with open(Path(out_dir) / "exp_measure.txt", "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return model

    s.write_out = write_with_measure


def case_latency(s):
    p = s.p
    cycle = s.prologue()
    member = {}
    groups = []
    trainings = [p.t_reset] + ([256] if p.t_reset != 256 else [])
    for t in trainings:
        name = f"t{t}"
        groups.append((name, t, p.eq_m_reset, "bound,spec" if t == p.t_reset else "spec"))
        if t != s.t:
            cycle = s.set_train(cycle, t, p.eq_m_reset) + 2
        for index in range(30 if t == p.t_reset else 15):
            x = s.trained(s.payload(p.half, 6 * p.lanes), snr=float(s.rng.uniform(10, 30)),
                          swap=bool(s.rng.integers(0, 2)))
            member[cycle] = name
            s.burst(cycle, x, int(s.rng.integers(0, 256)))
            cycle += s.solo() + int(s.rng.integers(0, 40))
    s.final_reads(cycle)
    measured(s, groups, member)


def case_sustained(s):
    p = s.p
    cycle = s.prologue()
    member = {}
    acq = s.acq()
    groups = [("paced", s.t, s.m, "rate"), ("faster", s.t, s.m, "load"),
              ("b2b", s.t, s.m, "load")]

    # one burst every ACQ cycles keeps the engine busy without a drop, two cycles less
    # drops a job now and then
    for name, period, count in (("paced", acq, 12), ("faster", acq - 2, 20)):
        for index in range(count):
            member[cycle + index * period] = name
            x = s.trained(s.payload(p.half, min(4 * p.lanes, (period - 3) * p.lanes - s.t)))
            s.burst(cycle + index * period, x, int(s.rng.integers(0, 8)))
        cycle += count * period + s.solo()

    # trained bursts two idle beats apart for about 12 job lengths
    length = s.t + p.half + 2 * p.lanes
    end = cycle + 12 * acq
    while cycle < end:
        member[cycle] = "b2b"
        cycle = s.burst(cycle, s.trained(length - s.t), int(s.rng.integers(0, 8))) + 2
    s.final_reads()
    measured(s, groups, member)


def case_robust(s):
    p = s.p
    cycle = s.prologue()
    member = {}
    groups = [("train", s.t, s.m, "-"), ("noise", s.t, s.m, "stored"),
              ("zeros", s.t, s.m, "stored")]
    sources = [20, 21, 22, 23]

    # a reliable set stored for every source first
    for src in sources:
        member[cycle] = "train"
        s.burst(cycle, s.trained(2 * p.lanes), src)
        cycle += s.solo()

    kinds = ["noise"] * 100 + ["zeros"] * 100
    s.rng.shuffle(kinds)
    for index, kind in enumerate(kinds):
        length = s.t + p.half + int(s.rng.integers(0, 2 * p.lanes))
        if kind == "noise":
            x = s.noise(length, float(s.rng.uniform(16.0, 400.0)))
        else:
            x = s.zeros(length)
        member[cycle] = kind
        s.burst(cycle, x, sources[index % len(sources)])
        cycle += s.solo()
    s.final_reads()
    measured(s, groups, member)


CASES = {name[5:]: fn for name, fn in globals().items() if name.startswith("case_")}


def main():
    parser = argparse.ArgumentParser(description="Bursa-EQ scenarios and their expected vectors.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--t-max", type=int, default=512)
    parser.add_argument("--m-max", type=int, default=16)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    p = EqParams(lanes=args.lanes, ntaps=args.ntaps, t_max=args.t_max, m_max=args.m_max)
    scenario = Scenario(p, args.seed, args.case)
    CASES[args.case](scenario)
    model = scenario.write_out(args.out)
    if scenario.truth:
        np.savez_compressed(Path(args.out) / "truth.npz", **scenario.truth)
    kinds = [0, 0, 0]
    reasons = [0, 0, 0, 0]
    for burst in model.bursts:
        if getattr(burst, "chosen", False):
            kinds[burst.kind] += 1
            reasons[burst.reason] += 1
    print(f"{args.case}: {len(scenario.stim)} stimulus cycles, {len(model.bursts)} bursts, "
          f"{len(scenario.apb)} apb accesses, kinds new/stored/identity {kinds}, "
          f"reasons none/quality/short/busy {reasons}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
