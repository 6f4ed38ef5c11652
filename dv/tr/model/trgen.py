import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import trchannel as tc  # noqa: E402
import trmodel as tm  # noqa: E402
import trparams  # noqa: E402
import trref  # noqa: E402

RESET = 4
LEAD = 6
CLEAN = dict(dgd=0.0, dispersion=0.0, offset=0.0, skew=[0.0, 0.0], amp_db=[0.0, 0.0],
             phase_deg=[0.0, 0.0])


class Scenario:
    def __init__(self, p, seed, name, cycles):
        self.p = p
        self.cycles = cycles
        self.ch = tc.TrChannel(seed, name, p.lanes, cycles)
        self.rng = self.ch.rng
        self.stim = tm.Stim.make(p, cycles, reset_cycles=RESET)
        self.apb_cycle = RESET
        self.pattern = tc.random_pattern(self.rng, p.d)
        self.grants = []
        self.epoch = RESET

    # apb
    def access(self, write, addr, data=0, strb=0xF, cycle=None):
        cycle = self.apb_cycle if cycle is None else cycle
        self.stim.apb.append(tm.Access(cycle, write, addr, data, strb))
        self.apb_cycle = cycle + 2
        return cycle

    def write(self, addr, data, **kw):
        return self.access(True, addr, data, **kw)

    def read(self, addr, **kw):
        return self.access(False, addr, **kw)

    def program(self, nibbles=None, commit=True):
        nibbles = self.pattern if nibbles is None else nibbles
        for w, word in enumerate(trref.pattern_words(nibbles)):
            self.write(tm.ADDR_PATTERN + 4 * w, word)
        if commit:
            self.write(tm.ADDR_PAT_COMMIT, 1)

    # bursts and grants
    def beat_time(self, beat):
        return beat * self.p.lanes

    def span(self, t0, half, length):
        return trref.span_beats(self.p, t0, half, length)

    def grant(self, t0, half, length, src=None, cycle=None, lead=LEAD):
        fb, _ = self.span(t0, half, length)
        src = int(self.rng.integers(0, 256)) if src is None else src
        cycle = self.epoch + fb - lead if cycle is None else cycle
        g = tm.Grant(cycle, src, t0, length, half)
        self.stim.grants.append(g)
        self.grants.append(g)
        return g

    def burst(self, t0, half, length, arrival=None, level_db=None, snr_db=20.0, ppm=0.0,
              draw=None, clip_gain=1.0, pattern=None, symbols=None, grant=True, **grant_kw):
        """a burst arriving at T0 + arrival (symbols), its grant, noise over its whole span"""
        if arrival is None:
            arrival = self.rng.uniform(-half + 0.5, half - 0.5)
        if level_db is None:
            level_db = self.rng.uniform(-12, 0)
        draw = draw if draw is not None else self.ch.draw()
        pattern = self.pattern if pattern is None else pattern
        start = self.epoch * self.p.lanes + t0 + arrival
        spec = tc.BurstSpec(start=start, length=length + 4, pattern=pattern, level_db=level_db,
                            snr_db=snr_db, ppm=ppm, draw=draw, clip_gain=clip_gain,
                            noise_margin=2 * half + 2 * self.p.lanes, symbols=symbols)
        truth = self.ch.add_burst(spec)
        if grant:
            self.grant(t0, half, length, **grant_kw)
        return truth

    def noise(self, t0, half, length, level_db=0.0):
        first = 2 * (self.epoch * self.p.lanes + t0 - half) - 4 * self.p.lanes
        count = 2 * (2 * half + length) + 8 * self.p.lanes
        self.ch.noise(first, count, tc.level_amplitude(level_db))

    def next_t0(self, t0, half, length, half_next, gap=None):
        """T0 of a next grant whose span starts gap beats after this one's ends"""
        p = self.p
        gap = p.span_gap if gap is None else gap
        _, lb = self.span(t0, half, length)
        t = (lb + gap) * p.lanes + half_next + 2
        while self.span(t, half_next, 0)[0] < lb + gap:
            t += 1
        while self.span(t - 1, half_next, 0)[0] >= lb + gap:
            t -= 1
        return t

    def end_cycle(self, t0, half, length):
        _, lb = self.span(t0, half, length)
        return self.epoch + lb + self.p.latency + 2

    def finish(self, gaps=()):
        self.stim.samples = self.ch.samples_int()
        for c in gaps:
            self.stim.valid[c] = 0
        return self.stim


def first_t0(p, half, lead_beats=None):
    """the earliest T0 whose window starts after the pattern is programmed"""
    beats = lead_beats if lead_beats is not None else 2 * (p.pat_words + 1) + LEAD + 2
    return beats * p.lanes + half + 2


# cases

def read_totals(sc, cycle):
    """every counter and STATUS, read from the given cycle on"""
    sc.apb_cycle = cycle
    for k in range(len(tm.COUNTERS)):
        sc.read(tm.ADDR_COUNTERS + 4 * k)
    sc.read(tm.ADDR_STATUS)


def case_mid_window(sc):
    p = sc.p
    sc.program()
    half = min(p.w_max, 24)
    t0 = first_t0(p, half)
    sc.burst(t0, half, 3 * p.lanes + 5, arrival=0.3, level_db=-3, snr_db=20)
    t1 = sc.next_t0(t0, half, 3 * p.lanes + 5, half, gap=6)
    sc.burst(t1, half, 2 * p.lanes, arrival=-1.7, level_db=-6, snr_db=14)
    return sc.end_cycle(t1, half, 2 * p.lanes)


def case_window_edges(sc):
    p = sc.p
    sc.program()
    half = p.w_max
    length = p.d + p.lanes
    t0 = first_t0(p, half)
    t = t0
    for arrival in (-half + 0.05, half - 0.05, -half + 0.3, half - 0.3):
        sc.burst(t, half, length, arrival=arrival, level_db=-2, snr_db=25, draw=sc.ch.draw(**CLEAN))
        last = t
        t = sc.next_t0(t, half, length, half, gap=4)
    return sc.end_cycle(last, half, length)


def case_alignment(sc, count=None):
    """first symbol at every sample of the input beat, odd and even"""
    p = sc.p
    sc.program()
    half = 2
    length = p.d
    positions = list(range(p.spb)) if count is None else [
        int(v) for v in np.linspace(0, p.spb - 1, count).round()]
    t = first_t0(p, half)
    last = t
    for pos in positions:
        # the burst's first sample lies at position pos of its beat
        base = (t // p.lanes + 1) * p.lanes
        t0 = base + pos // 2
        arrival = (pos % 2) * 0.5 + float(sc.rng.uniform(-0.1, 0.1))
        sc.burst(t0, half, length, arrival=arrival, level_db=-1, snr_db=30,
                 draw=sc.ch.draw(**CLEAN))
        last = t0
        t = sc.next_t0(t0, half, length, half)
    return sc.end_cycle(last, half, length)


def case_closest(sc, count=8):
    """grants at the closest spacing with short bursts"""
    p = sc.p
    sc.program()
    half = min(32, p.w_max)
    length = p.d
    t = first_t0(p, half)
    last = t
    for k in range(count):
        sc.burst(t, half, length + int(sc.rng.integers(0, p.lanes)) if k % 2 else length,
                 snr_db=18)
        last = t
        length_k = sc.grants[-1].length
        t = sc.next_t0(t, half, length_k, half)
    return sc.end_cycle(last, half, sc.grants[-1].length)


def case_long_burst(sc, beats=200):
    p = sc.p
    sc.program()
    half = min(16, p.w_max)
    length = beats * p.lanes - 3
    t0 = first_t0(p, half)
    sc.burst(t0, half, length, level_db=-4, snr_db=16, ppm=5.0)
    return sc.end_cycle(t0, half, length)


def case_levels(sc):
    p = sc.p
    sc.program()
    half = min(p.w_max, 40)
    length = p.d + 2 * p.lanes
    t = first_t0(p, half)
    for k, level in enumerate((-12.0, 0.0, -12.0, 0.0)):
        sc.burst(t, half, length, level_db=level, snr_db=6 if k < 2 else 16)
        last = t
        t = sc.next_t0(t, half, length, half, gap=5)
    return sc.end_cycle(last, half, length)


def case_dgd15(sc):
    p = sc.p
    sc.program()
    half = min(p.w_max, 20)
    length = p.d + 3 * p.lanes
    t = first_t0(p, half)
    for k in range(3):
        sc.burst(t, half, length, snr_db=12, draw=sc.ch.draw(dgd=15e-12))
        last = t
        t = sc.next_t0(t, half, length, half, gap=5)
    return sc.end_cycle(last, half, length)


def case_disp340(sc):
    p = sc.p
    sc.program()
    half = min(p.w_max, 20)
    length = p.d + 3 * p.lanes
    t = first_t0(p, half)
    for k in range(3):
        arrival = int(sc.rng.integers(-half + 2, half - 2)) + 0.25
        sc.burst(t, half, length, arrival=arrival, snr_db=12, draw=sc.ch.draw(dispersion=340.0))
        last = t
        t = sc.next_t0(t, half, length, half, gap=5)
    return sc.end_cycle(last, half, length)


def case_settings_write(sc):
    """pattern, threshold, level and smoothing written while a window runs"""
    p = sc.p
    sc.program()
    half = min(p.w_max, 32)
    length = p.d + p.lanes
    t0 = first_t0(p, half, 4 * p.pat_words + 2 * LEAD + 8)
    sc.burst(t0, half, length, snr_db=20)
    fb, lb = sc.span(t0, half, length)
    other = tc.random_pattern(sc.rng, p.d)

    # new settings complete in the window's first beat and after, so the first burst keeps the old
    sc.apb_cycle = sc.epoch + fb - 2 * p.pat_words - 1
    for w, word in enumerate(trref.pattern_words(other)):
        sc.write(tm.ADDR_PATTERN + 4 * w, word)
    sc.write(tm.ADDR_PAT_COMMIT, 1, cycle=sc.epoch + fb - 1)
    sc.write(tm.ADDR_THR, 0x3000)
    sc.write(tm.ADDR_LEVEL, 200)
    sc.write(tm.ADDR_SMOOTH, 2)

    # the second burst sends the new pattern, the third the old one, which now is not found
    t1 = sc.next_t0(t0, half, length, half, gap=5)
    sc.burst(t1, half, length, pattern=other, snr_db=20)
    t2 = sc.next_t0(t1, half, length, half, gap=5)
    sc.burst(t2, half, length, snr_db=20)
    sc.read(tm.ADDR_THR)
    return sc.end_cycle(t2, half, length)


def case_reset_mid(sc):
    """reset while a burst leaves, then the first burst after reset"""
    p = sc.p
    sc.program()
    half = min(p.w_max, 16)
    length = 6 * p.lanes
    t0 = first_t0(p, half)
    sc.burst(t0, half, length, snr_db=20)
    t1 = sc.next_t0(t0, half, length, half)
    sc.burst(t1, half, length, snr_db=20)
    fb0, _ = sc.span(t0, half, length)
    res_start = sc.epoch + fb0 + p.latency + 4
    for c in range(res_start, res_start + 3):
        sc.stim.rst_n[c] = 0
    sc.epoch = res_start + 3
    # an access in the first cycle after reset, then the pattern again
    sc.apb_cycle = sc.epoch
    sc.read(tm.ADDR_THR)
    sc.program()
    t2 = first_t0(p, half)
    sc.burst(t2, half, length, snr_db=20)
    sc.read(tm.ADDR_COUNTERS)
    return sc.end_cycle(t2, half, length)


def case_reset_sweep(sc):
    """one-cycle resets from before a burst's first output beat to after the last of the burst
    behind it, each followed by a grant offered in the first cycle after the reset and the
    pattern programmed again"""
    p = sc.p
    half = min(p.w_max, 16)
    length = 2 * p.lanes
    t0 = first_t0(p, half)
    t1 = sc.next_t0(t0, half, length, half)
    fb, _ = sc.span(t0, half, length)
    _, lb = sc.span(t1, half, length)
    end = None
    for offset in range(fb - 7, lb + 9):
        sc.write(tm.ADDR_IRQ_EN, 0x7F)
        sc.program()
        sc.burst(t0, half, length, arrival=float(sc.rng.uniform(-4, 4)), snr_db=20)
        sc.burst(t1, half, length, snr_db=20)
        low = sc.epoch + offset + p.latency
        sc.stim.rst_n[low] = 0
        sc.epoch = low + 1

        # the pattern reads as zero until it is programmed again
        sc.apb_cycle = sc.epoch
        sc.read(tm.ADDR_THR)
        sc.read(tm.ADDR_IRQ_EN)
        early = 4 * p.lanes + half + 2
        sc.burst(early, half, length, snr_db=20, cycle=sc.epoch)
        end = sc.end_cycle(early, half, length)
    read_totals(sc, end + 12)
    return sc.apb_cycle + 12


def case_not_sent(sc):
    """noise alone and zeros in granted windows"""
    p = sc.p
    sc.program()
    # at D = 32 the reset threshold lets about one noise window in ten through
    if p.d < 128:
        sc.write(tm.ADDR_THR, 0x4000)
    half = min(p.w_max, 32)
    length = p.d + p.lanes
    t = first_t0(p, half) + 2 * p.lanes
    sc.noise(t, half, length, level_db=0.0)
    sc.grant(t, half, length)
    t1 = sc.next_t0(t, half, length, half, gap=4)
    sc.grant(t1, half, length)
    t2 = sc.next_t0(t1, half, length, half, gap=4)
    sc.noise(t2, half, length, level_db=-12.0)
    sc.grant(t2, half, length)
    t3 = sc.next_t0(t2, half, length, half, gap=4)
    sc.burst(t3, half, length, snr_db=20)
    end = sc.end_cycle(t3, half, length)
    read_totals(sc, end + 12)
    return sc.apb_cycle + 2


def case_refusals(sc):
    """late, out of order, overlapping and out of range grants between accepted ones"""
    p = sc.p
    sc.program()
    sc.write(tm.ADDR_IRQ_EN, 0x7F)
    half = min(p.w_max, 16)
    length = p.d
    t0 = first_t0(p, half) + 4 * p.lanes
    fb0, lb0 = sc.span(t0, half, length)
    sc.burst(t0, half, length, snr_db=20)

    # range: L below D, W zero, W above W_MAX
    c = sc.grants[-1].cycle
    t_next = sc.next_t0(t0, half, length, half)
    sc.grant(t_next, half, p.d - 1, cycle=c + 1)
    sc.grant(t_next, 0, length, cycle=c + 1)
    sc.grant(t_next, p.w_max + 1, length, cycle=c + 1)
    # order: T0 not after the last accepted one
    sc.grant(t0, half, length, cycle=c + 1)
    # overlap: span two beats after the last one's
    t_over = sc.next_t0(t0, half, length, half, gap=2)
    sc.grant(t_over, half, length, cycle=c + 1)
    # accepted at exactly TR_SPAN_GAP
    sc.burst(t_next, half, length, snr_db=20, cycle=c + 2)
    fb1, _ = sc.span(t_next, half, length)
    t_late = sc.next_t0(t_next, half, length, half, gap=6)
    fb_late, _ = sc.span(t_late, half, length)
    sc.grant(t_late, half, length, cycle=sc.epoch + fb_late - 1)
    t3 = sc.next_t0(t_next, half, length, half, gap=12)
    fb3, _ = sc.span(t3, half, length)
    sc.burst(t3, half, length, snr_db=20, cycle=sc.epoch + fb3 - 2)
    end = sc.end_cycle(t3, half, length)
    read_totals(sc, end + 12)
    sc.write(tm.ADDR_STATUS, 0x0F)
    sc.read(tm.ADDR_STATUS)
    sc.write(tm.ADDR_STATUS, 0x70)
    sc.read(tm.ADDR_STATUS)
    return sc.apb_cycle + 12


def case_grant_queue(sc):
    """sixteen grants waiting, the queue full, then freed as windows start"""
    p = sc.p
    sc.program()
    half = 4
    length = p.d
    offer = 3 * p.pat_words + 4
    t = (offer + 24) * p.lanes + half + 2
    last = t
    for k in range(20):
        sc.burst(t, half, length, snr_db=20, cycle=sc.epoch + offer + k)
        last = t
        t = sc.next_t0(t, half, length, half)
    return sc.end_cycle(last, half, length)


def case_short_burst(sc):
    """L = D, shorter than the pattern and the tone window together, and one symbol more"""
    p = sc.p
    sc.program()
    sc.write(tm.ADDR_SMOOTH, 1)
    half = min(p.w_max, 8)
    t = first_t0(p, half)
    for length in (p.d, p.d + 1, p.d, p.lanes * ((p.d + p.lanes - 1) // p.lanes) + 1):
        sc.burst(t, half, length, snr_db=20)
        last, last_len = t, length
        t = sc.next_t0(t, half, length, half)
    return sc.end_cycle(last, half, last_len)


def case_clipped(sc):
    p = sc.p
    sc.program()
    half = min(p.w_max, 16)
    length = p.d + 2 * p.lanes
    t = first_t0(p, half)
    for gain in (3.0, 8.0):
        sc.burst(t, half, length, level_db=0.0, snr_db=20, clip_gain=gain)
        last = t
        t = sc.next_t0(t, half, length, half, gap=4)
    return sc.end_cycle(last, half, length)


def case_drift_limit(sc, beats=60):
    """a sampling clock offset that moves the phase past one symbol within the burst"""
    p = sc.p
    sc.program()
    sc.write(tm.ADDR_SMOOTH, 2)
    sc.write(tm.ADDR_IRQ_EN, 1 << 5)
    half = min(p.w_max, 8)
    length = beats * p.lanes
    t0 = first_t0(p, half)
    ppm = 2.5e6 / length
    sc.burst(t0, half, length, level_db=-2, snr_db=25, ppm=ppm, arrival=0.4,
             draw=sc.ch.draw(**CLEAN))
    end = sc.end_cycle(t0, half, length)
    sc.apb_cycle = end + 12
    sc.read(tm.ADDR_COUNTERS + 4 * 7)
    sc.read(tm.ADDR_STATUS)
    return sc.apb_cycle + 12


def case_gaps(sc):
    p = sc.p
    sc.program()
    half = min(p.w_max, 16)
    length = 4 * p.lanes
    t0 = first_t0(p, half)
    sc.burst(t0, half, length, snr_db=20)
    fb, lb = sc.span(t0, half, length)
    t1 = sc.next_t0(t0, half, length, half, gap=4)
    sc.burst(t1, half, length, snr_db=20)
    gaps = [sc.epoch + fb + 1, sc.epoch + fb + 3, sc.epoch + lb - 1, sc.epoch + lb + 1]
    end = sc.end_cycle(t1, half, length)
    sc.apb_cycle = end + 12
    sc.read(tm.ADDR_COUNTERS + 4 * 8)
    sc.read(tm.ADDR_STATUS)
    sc.gaps = gaps
    return sc.apb_cycle + 12


def case_apb(sc):
    """register map, reset values, illegal writes, pattern buffer and commit, W1C, interrupt"""
    p = sc.p
    # an access in the first cycle after reset
    sc.read(tm.ADDR_ID)
    for addr in (tm.ADDR_PARAMS, tm.ADDR_THR, tm.ADDR_LEVEL, tm.ADDR_SMOOTH, tm.ADDR_PAT_COMMIT,
                 tm.ADDR_TIME, tm.ADDR_STATUS, tm.ADDR_IRQ_EN, tm.ADDR_PATTERN):
        sc.read(addr)
    for k in range(len(tm.COUNTERS)):
        sc.read(tm.ADDR_COUNTERS + 4 * k)

    # legal and illegal writes
    sc.write(tm.ADDR_THR, 0x1234)
    sc.write(tm.ADDR_THR, 0x10000)
    sc.write(tm.ADDR_THR, 0x4321, strb=0x3)
    sc.read(tm.ADDR_THR)
    sc.write(tm.ADDR_LEVEL, 0)
    sc.write(tm.ADDR_LEVEL, 512)
    sc.write(tm.ADDR_LEVEL, 511)
    sc.read(tm.ADDR_LEVEL)
    sc.write(tm.ADDR_LEVEL, 1)
    sc.read(tm.ADDR_LEVEL)
    for value in (0, 9, 15, 16, 1, 8, 5):
        sc.write(tm.ADDR_SMOOTH, value)
    sc.read(tm.ADDR_SMOOTH)
    sc.write(tm.ADDR_PAT_COMMIT, 2)
    sc.write(tm.ADDR_PAT_COMMIT, 0)
    for addr in (tm.ADDR_ID, tm.ADDR_PARAMS, tm.ADDR_TIME, tm.ADDR_COUNTERS, tm.ADDR_COUNTERS + 0x20):
        sc.write(addr, 0)
    sc.write(tm.ADDR_STATUS, 0x80)
    sc.write(tm.ADDR_IRQ_EN, 0x80)
    sc.write(tm.ADDR_IRQ_EN, 0x7F)
    sc.read(tm.ADDR_IRQ_EN)
    for addr in (0x01C, 0x028, 0x0FC, 0x124, 0x3FC, tm.ADDR_PATTERN + 4 * p.pat_words, 0x7FC, 0xFFC,
                 0x009, 0x402, tm.ADDR_COUNTERS + 1):
        sc.read(addr)
        sc.write(addr, 1)
    sc.write(tm.ADDR_PATTERN, 0xDEADBEEF, strb=0xE)
    words = [int(sc.rng.integers(0, 1 << 32)) for _ in range(p.pat_words)]
    for w, word in enumerate(words):
        sc.write(tm.ADDR_PATTERN + 4 * w, word)
    for w in range(p.pat_words):
        sc.read(tm.ADDR_PATTERN + 4 * w)
    sc.read(tm.ADDR_TIME)
    sc.read(tm.ADDR_TIME)

    # a refused grant sets STATUS and, with IRQ_EN, the interrupt; W1C clears it
    g_cycle = sc.apb_cycle + 2
    sc.grant(10, 1, p.d - 1, cycle=g_cycle)
    sc.apb_cycle = g_cycle + 20
    sc.read(tm.ADDR_STATUS)
    sc.read(tm.ADDR_COUNTERS + 4)
    sc.write(tm.ADDR_STATUS, 0x01)
    sc.read(tm.ADDR_STATUS)
    sc.write(tm.ADDR_IRQ_EN, 0)
    sc.apb_cycle += 10
    sc.read(tm.ADDR_STATUS)
    return sc.apb_cycle + 10


def case_random(sc, count=6):
    p = sc.p
    sc.program()
    sc.write(tm.ADDR_IRQ_EN, int(sc.rng.integers(0, 128)))
    if sc.rng.random() < 0.5:
        sc.write(tm.ADDR_SMOOTH, int(sc.rng.integers(1, 9)))
    if sc.rng.random() < 0.5:
        sc.write(tm.ADDR_LEVEL, int(sc.rng.integers(64, 300)))
    t = first_t0(p, p.w_max)
    gaps = []
    last = None
    for k in range(count):
        half = int(sc.rng.integers(1, p.w_max + 1))
        length = int(sc.rng.integers(p.d, p.d + 4 * p.lanes))
        if last is not None:
            t = sc.next_t0(last[0], last[1], last[2], half, gap=int(sc.rng.integers(3, 7)))
        kind = sc.rng.random()
        if kind < 0.15:
            sc.noise(t, half, length, level_db=float(sc.rng.uniform(-12, 0)))
            sc.grant(t, half, length)
        else:
            sc.burst(t, half, length, snr_db=float(sc.rng.uniform(8, 25)),
                     ppm=float(sc.rng.uniform(-50, 50)))
        fb, lb = sc.span(t, half, length)
        if sc.rng.random() < 0.3:
            gaps.append(sc.epoch + int(sc.rng.integers(fb, lb + 1)))
        last = (t, half, length)
    sc.gaps = gaps
    end = sc.end_cycle(*last)
    read_totals(sc, end + 12)
    return sc.apb_cycle + 12


CASES = {
    "mid_window": case_mid_window,
    "window_edges": case_window_edges,
    "alignment": case_alignment,
    "alignment16": lambda sc: case_alignment(sc, count=16),
    "closest": case_closest,
    "long_burst": case_long_burst,
    "levels": case_levels,
    "dgd15": case_dgd15,
    "disp340": case_disp340,
    "settings_write": case_settings_write,
    "reset_mid": case_reset_mid,
    "reset_sweep": case_reset_sweep,
    "not_sent": case_not_sent,
    "refusals": case_refusals,
    "grant_queue": case_grant_queue,
    "short_burst": case_short_burst,
    "clipped": case_clipped,
    "drift_limit": case_drift_limit,
    "gaps": case_gaps,
    "apb": case_apb,
    "random": case_random,
}


def generate(case, build, seed, out=None, cycles=None):
    p = trparams.build(build)
    size = cycles or 4096
    sc = Scenario(p, seed, f"{case}-{build}", size)
    sc.gaps = ()
    end = CASES[case](sc)
    stim = sc.finish(gaps=sc.gaps)
    # cut the stimulus to the scenario's end
    end = int(end) + 4
    if end > size:
        raise tm.ModelError(f"scenario needs {end} cycles, more than {size}")
    stim.rst_n = stim.rst_n[:end]
    stim.valid = stim.valid[:end]
    stim.samples = stim.samples[:, :end * p.spb]
    if out is None:
        return tm.Model(stim), stim
    return tm.write_vectors(stim, out), stim


def main():
    parser = argparse.ArgumentParser(description="Bursa-TR top-level vectors")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--build", default="prod", choices=sorted(trparams.BUILDS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=None)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    model, stim = generate(args.case, args.build, args.seed, args.out, args.cycles)
    bursts = model.bursts
    found = sum(1 for b in bursts if b["found"])
    print(f"{args.case} {args.build} seed {args.seed}: {stim.cycles} cycles, {len(bursts)} bursts, "
          f"{found} found, {len(model.refused)} refused")


if __name__ == "__main__":
    main()
