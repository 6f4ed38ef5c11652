#!/usr/bin/env python3
import argparse
import bisect
import random
import sys
from pathlib import Path
from types import SimpleNamespace

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "eq" / "model"))

from eqparams import EqParams  # noqa: E402
from eqmodel import parse_framing  # noqa: E402


class Stimulus:
    def __init__(self, p, rng):
        self.p = p
        self.rng = rng
        self.cycles = []
        self.cfg = dict(t=p.t_max, m=p.eq_m_max, amp=128, lam=4096, thr=0x8000, bank=0)
        self.slot_free = 3
        self.pending_cfg = {}
        self.jitter = 0.0

    # cycle entries
    def add(self, valid=0, start=0, src=0, lanes=0, last=0, rst=1):
        if self.pending_cfg.get(len(self.cycles)):
            self.cfg = dict(self.cfg, **self.pending_cfg.pop(len(self.cycles)))
        # settings and slots also change inside bursts
        if self.rng.random() < self.jitter:
            self.slot_free ^= 1 << self.rng.randrange(2)
        if self.rng.random() < self.jitter:
            self.random_cfg()
        self.cycles.append(dict(rst=rst, valid=valid, start=start, src=src, lanes=lanes, last=last,
                                cfg=dict(self.cfg), slot_free=self.slot_free))

    def idle(self, count):
        for _ in range(count):
            self.add()

    def reset(self, count):
        for _ in range(count):
            self.add(rst=0, valid=self.rng.random() < 0.5, start=self.rng.random() < 0.5,
                     src=self.rng.randrange(256), last=self.rng.random() < 0.3)

    def burst(self, beats, src=None, lanes=None, tlast=True):
        src = self.rng.randrange(256) if src is None else src
        lanes = self.rng.randrange(1, self.p.lanes + 1) if lanes is None else lanes
        for beat in range(beats):
            last = tlast and beat == beats - 1
            self.add(valid=1, start=beat == 0, src=src, lanes=lanes if last else 0, last=last)

    def stray(self, beats, last_at_end=False):
        for beat in range(beats):
            self.add(valid=1, src=self.rng.randrange(256),
                     last=last_at_end and beat == beats - 1)

    def set_cfg(self, **fields):
        self.cfg = dict(self.cfg, **fields)

    def cfg_at(self, offset, **fields):
        # applies from the cycle offset cycles after the next one added
        self.pending_cfg[len(self.cycles) + offset] = fields

    def random_cfg(self):
        p = self.p
        self.set_cfg(t=64 * self.rng.randrange(1, p.t_max // 64 + 1),
                     m=self.rng.randrange(1, p.eq_m_max + 1), amp=self.rng.randrange(256),
                     lam=self.rng.randrange(1 << p.lambda_w), thr=self.rng.randrange(1 << 16),
                     bank=self.rng.randrange(2))

    def tb(self):
        return self.cfg["t"] // self.p.lanes


def directed(p, stim, rng):
    lanes, half = p.lanes, p.half
    stim.reset(4)
    stim.idle(3)

    # training lengths around T at several T
    for t in sorted({64, 128, p.t_max}):
        stim.set_cfg(t=t, bank=0)
        tb = stim.tb()
        for beats, last_lanes in [(tb + 4, lanes), (tb, lanes), (tb, lanes - 1), (tb - 1, lanes),
                                  (tb + 1, half - 1), (tb + 1, half), (tb + 1, 0), (tb + 1, lanes + 1),
                                  (1, 1), (tb + 2, 1)]:
            if beats < 1:
                continue
            stim.burst(beats, lanes=last_lanes)
            stim.idle(rng.randrange(0, 3))
        # cut right after the training, by an idle and by a start
        stim.burst(tb + 1, tlast=False)
        stim.idle(2)
        stim.burst(tb, tlast=False)
        stim.burst(tb + 3)
        stim.idle(40)

    # one-beat bursts 3 cycles apart, then closer
    stim.set_cfg(t=64)
    for _ in range(6):
        stim.burst(1, lanes=rng.randrange(1, lanes + 1))
        stim.idle(2)
    stim.burst(1)
    stim.burst(1)
    stim.idle(1)
    stim.burst(1)
    stim.idle(5)

    # refused starts: inside an open burst, with and without tlast, and discard up to tlast
    stim.burst(2, tlast=False)
    stim.burst(4)
    stim.idle(3)
    stim.burst(1)
    stim.burst(3)
    stim.idle(3)
    stim.burst(2)
    stim.burst(1)
    stim.stray(2, last_at_end=True)
    stim.stray(2)
    stim.idle(4)

    # start inside an open burst after the spacing
    stim.set_cfg(t=128)
    stim.burst(5, tlast=False)
    stim.burst(stim.tb() + 2)
    stim.burst(3, tlast=False)
    stim.burst(3, tlast=False)
    stim.burst(3)
    stim.idle(2)

    # idle inside a burst, then beats with no open burst
    stim.burst(4, tlast=False)
    stim.idle(1)
    stim.stray(3, last_at_end=True)
    stim.stray(2)
    stim.idle(1)
    stim.stray(1)
    stim.idle(6)

    # back to back from other sources
    stim.set_cfg(t=64 * max(1, p.t_max // 128))
    for src in (1, 2, 3, 4, 200, 255):
        stim.burst(stim.tb() + 1, src=src, lanes=lanes)
    stim.idle(30)

    # settings written around the first beat
    for offset in (-1, 0, 1, 2):
        stim.set_cfg(t=p.t_max, bank=0, m=1)
        stim.cfg_at(offset + 1, t=64, bank=1, m=2, amp=0x5a, lam=0x12345, thr=0x777)
        stim.idle(1)
        stim.burst(p.t_max // lanes + 2)
        stim.idle(5)

    # slots: none free, one free, toggling
    for free in (0, 1, 2, 3, 0, 2):
        stim.slot_free = free
        stim.burst(3)
        stim.idle(4)
    stim.slot_free = 3

    # reset in mid-burst and right after a start
    stim.set_cfg(t=128)
    stim.burst(6, tlast=False)
    stim.reset(2)
    stim.stray(2, last_at_end=True)
    stim.burst(3)
    stim.idle(2)
    stim.burst(1, tlast=False)
    stim.reset(1)
    stim.burst(5)
    stim.burst(2, tlast=False)
    stim.add(rst=0)
    stim.idle(2)

    # long idle so that the line drains and the store is read
    stim.set_cfg(t=p.t_max)
    stim.burst(p.t_max // lanes + 3)
    stim.idle(2)
    stim.burst(p.t_max // lanes + 3)
    stim.idle(p.eq_delay_beats + 20)


def random_traffic(p, stim, rng, cycles, reset_rate):
    lanes = p.lanes
    while len(stim.cycles) < cycles:
        if rng.random() < 0.05:
            stim.random_cfg()
        if rng.random() < 0.15:
            stim.slot_free = rng.randrange(4)
        tb = stim.tb()
        kind = rng.random()
        if kind < 0.45:
            beats = max(1, tb + rng.randrange(-2, 4)) if rng.random() < 0.6 else rng.randrange(1, 2 * tb + 4)
            choice = rng.random()
            if choice < 0.1:
                last_lanes = rng.choice([0, lanes + 1, (1 << p.lane_cnt_w) - 1])
            elif choice < 0.4:
                last_lanes = rng.choice([1, p.half - 1, p.half, p.half + 1, lanes - 1, lanes])
            else:
                last_lanes = rng.randrange(1, lanes + 1)
            stim.burst(beats, lanes=max(0, last_lanes))
        elif kind < 0.55:
            stim.burst(rng.randrange(1, tb + 3), tlast=False)
        elif kind < 0.62:
            stim.burst(rng.randrange(1, 3), tlast=rng.random() < 0.5)
            stim.burst(rng.randrange(1, 4), tlast=rng.random() < 0.7)
        elif kind < 0.68:
            stim.stray(rng.randrange(1, 4), last_at_end=rng.random() < 0.5)
        elif kind < 0.68 + reset_rate:
            if rng.random() < 0.5:
                stim.burst(rng.randrange(1, tb + 3), tlast=False)
            stim.reset(rng.randrange(1, 4))
        gap = rng.choice([0, 0, 0, 1, 2, 3, 5, 8]) if rng.random() < 0.9 else rng.randrange(10, 80)
        stim.idle(gap)
    stim.idle(p.eq_delay_beats + 20)


def model(p, stim, rng, read_rate):
    cycles = stim.cycles
    n = len(cycles)
    lanes = p.lanes
    line = p.eq_delay_beats

    # port values and banks
    rst = [c["rst"] for c in cycles]
    tuser = [c["start"] | (c["src"] << 1) | (c["lanes"] << (1 + p.src_w)) for c in cycles]
    words = [rng.getrandbits(32) for _ in range(n)]
    bank_writes = [None] * n
    initial = [rng.getrandbits(p.bank_w) for _ in range(2)]
    value, bank_at = list(initial), []
    for cycle in range(n):
        if rng.random() < 0.3:
            bank, word = rng.randrange(2), rng.randrange(p.bank_w // 32)
            data = rng.getrandbits(32)
            value[bank] = value[bank] & ~(0xFFFFFFFF << (32 * word)) | (data << (32 * word))
            bank_writes[cycle] = (bank, word, data)
        bank_at.append(list(value))

    # framing of the block model
    sc = SimpleNamespace(rst_n=rst, tvalid=[c["valid"] for c in cycles], tuser=tuser,
                         tlast=[c["last"] for c in cycles], beat_ref=list(range(n)))
    bursts, framing, truncations, _, _ = parse_framing(p, sc)

    low = [0] * (n + 1)
    last_low = [-1] * n
    for cycle in range(n):
        low[cycle + 1] = low[cycle] + (0 if rst[cycle] else 1)
        last_low[cycle] = cycle if not rst[cycle] else (last_low[cycle - 1] if cycle else -1)

    def ok(first, last):
        # every register on the way loaded outside reset
        return first >= 0 and last < n and low[last + 1] - low[first] == 0

    exp = [dict(dl=None, desc=None, train=None, rd=None, evb=0, evf=0, evt=0) for _ in range(n)]

    # sequence numbers restart at each reset
    seq = {}
    counter, segment = 0, None
    for burst in bursts:
        if burst.segment != segment:
            counter, segment = 0, burst.segment
        seq[id(burst)] = counter % (1 << p.eq_seq_w)
        counter += 1

    store_writes = {}
    snap_writes = {0: [], 1: []}
    sweeps = []
    for burst in bursts:
        c = burst.t0
        cfg = cycles[c + 1]["cfg"] if c + 1 < n else cycles[c]["cfg"]
        free = cycles[c + 1]["slot_free"] if c + 1 < n else 0
        admitted = free != 0
        slot = 0 if free & 1 else 1
        number = seq[id(burst)]
        tb = cfg["t"] // lanes
        beats = len(burst.beat_cycles)
        length = (beats - 1) * lanes + burst.last_lanes

        if ok(c, c + 1) and c + 2 < n:
            exp[c + 2]["desc"] = (number, burst.src, int(admitted), slot if admitted else 0, cfg,
                                  c - last_low[c] - 1)
            exp[c + 2]["evb"] = 1
        # every accepted burst reports its training, so a short one that was not admitted is short
        if length >= cfg["t"]:
            event = c + tb + 2
            train = (number, slot if admitted else 0, 0, int(length < cfg["t"] + p.half))
        else:
            event = burst.beat_cycles[-1] + 3
            train = (number, slot if admitted else 0, 1, 1)
        if ok(c, event - 1) and event < n:
            exp[event]["train"] = train
        if admitted:
            if c + 1 < n and ok(c, c):
                snap_writes[slot].append((c + 1, bank_at[c + 1][cfg["bank"]]))
            if length >= cfg["t"]:
                sweeps.append((c + tb + 3, slot, tb))
            for beat, port in enumerate(burst.beat_cycles[:tb]):
                if ok(c, port + 1):
                    store_writes.setdefault((slot, beat), []).append((port + 2, port))

        for beat, port in enumerate(burst.beat_cycles):
            out = port + line
            if out < n and ok(port, out - 1):
                last = beat == beats - 1
                exp[out]["dl"] = (port, int(beat == 0), int(last),
                                  burst.last_lanes if last else lanes, burst.src, number,
                                  int(last and burst.truncated))

    for cycle in framing:
        if ok(cycle, cycle + 1) and cycle + 2 < n:
            exp[cycle + 2]["evf"] = 1
    for trigger, burst in truncations:
        if trigger + 1 < n:
            exp[trigger + 1]["evt"] = 1

    reads = plan_reads(p, rng, n, rst, low, store_writes, snap_writes, sweeps, read_rate)
    for cycle, (slot, beat, tag, port, bank) in reads.items():
        ref = (bank >> (4 * lanes * beat)) & ((1 << (4 * lanes)) - 1)
        exp[cycle + p.rd_lat]["rd"] = (port, ref, tag)
    return words, initial, bank_writes, reads, exp


def plan_reads(p, rng, n, rst, low, store_writes, snap_writes, sweeps, read_rate):
    tag_w = 2 + p.sweep_w + p.beat_idx_w + 2
    word_entries = {key: sorted(value) for key, value in store_writes.items()}
    snap_entries = {slot: sorted(value, key=lambda item: item[0]) for slot, value in snap_writes.items()}
    word_times = {key: [entry[0] for entry in value] for key, value in word_entries.items()}
    snap_times = {slot: [entry[0] for entry in value] for slot, value in snap_entries.items()}

    def quiet(first, last):
        return first >= 0 and last < n and low[last + 1] - low[first] == 0

    def latest(entries, times, cycle):
        # newest entry at or before cycle, and whether another lands in (cycle, cycle + 4]
        index = bisect.bisect_right(times, cycle) - 1
        after = index + 1 < len(times) and times[index + 1] <= cycle + 4
        return (entries[index] if index >= 0 else None), after

    def stable(slot, beat, cycle):
        # the word and the snapshot were written two or more cycles before the read, and
        # neither changes until the data is back
        word, word_moves = latest(word_entries.get((slot, beat), []), word_times.get((slot, beat), []),
                                  cycle - 2)
        snap, snap_moves = latest(snap_entries[slot], snap_times[slot], cycle - 2)
        if word is None or snap is None or word_moves or snap_moves:
            return None
        if not quiet(min(word[0], snap[0]), cycle + p.rd_lat):
            return None
        return word[1], snap[1]

    # every other sweep runs backwards, so the last training beat is read at the earliest start
    reads = {}
    for number, (start, slot, tb) in enumerate(sweeps):
        for step in range(tb):
            beat = tb - 1 - step if number % 2 else step
            cycle = start + step
            if cycle in reads or cycle + p.rd_lat >= n:
                continue
            found = stable(slot, beat, cycle)
            if found:
                reads[cycle] = (slot, beat, rng.getrandbits(tag_w), *found)
    for cycle in range(n - p.rd_lat):
        if cycle in reads or rng.random() >= read_rate:
            continue
        choices = [(slot, beat) for slot in (0, 1) for beat in range(p.tb_max)]
        rng.shuffle(choices)
        for slot, beat in choices[:6]:
            found = stable(slot, beat, cycle)
            if found:
                reads[cycle] = (slot, beat, rng.getrandbits(tag_w), *found)
                break
    return reads


def write(p, build, stim, words, initial, bank_writes, reads, exp):
    n = len(stim.cycles)
    rst = [c["rst"] for c in stim.cycles]
    now, lines = 0, []
    for cycle, c in enumerate(stim.cycles):
        cfg = c["cfg"]
        tuser = c["start"] | (c["src"] << 1) | (c["lanes"] << (1 + p.src_w))
        read = reads.get(cycle)
        rd = f"1 {read[0]} {read[1]} {read[2]:x}" if read else "0 0 0 0"
        bw = "1 {} {} {:x}".format(*bank_writes[cycle]) if bank_writes[cycle] else "0 0 0 0"
        lines.append(f"{c['rst']} {int(c['valid'])} {tuser:x} {int(c['last'])} {words[cycle]:x} "
                     f"{c['slot_free']} {rd} {cfg['t']} {cfg['m']} {cfg['amp']} {cfg['lam']} "
                     f"{cfg['thr']} {cfg['bank']} {bw}")
    (build / "stim.txt").write_text(f"{n} {p.bank_w // 32}\n" + "\n".join(lines) + "\n")

    # the banks start at random, before the write of cycle 0
    (build / "bank.txt").write_text("\n".join(f"{value:x}" for value in initial) + "\n")

    lines, seen_reset = [], False
    for cycle in range(n):
        checked = rst[cycle] and seen_reset
        seen_reset = seen_reset or not rst[cycle]
        if cycle > 0 and not rst[cycle - 1]:
            now = 0
        elif cycle > 0:
            now += 1
        e = exp[cycle]
        fields = [int(bool(checked)), now % (1 << p.eq_ts_w)]
        dl = e["dl"]
        fields += [1, *dl] if dl else [0, -1, 0, 0, 0, 0, 0, 0]
        desc = e["desc"]
        if desc:
            number, src, admitted, slot, cfg, t_first = desc
            fields += [1, number, src, admitted, slot, cfg["t"], cfg["m"], cfg["amp"], cfg["lam"],
                       cfg["thr"], cfg["bank"], t_first % (1 << p.eq_ts_w)]
        else:
            fields += [0] * 12
        train = e["train"]
        fields += [1, *train] if train else [0, 0, 0, 0, 0]
        rd = e["rd"]
        fields += [1, rd[0], f"{rd[1]:x}", f"{rd[2]:x}"] if rd else [0, -1, 0, 0]
        fields += [e["evb"], e["evf"], e["evt"]]
        lines.append(" ".join(str(field) for field in fields))
    (build / "exp.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("directed", "random"))
    parser.add_argument("build", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--t-max", type=int, default=512)
    parser.add_argument("--m-max", type=int, default=16)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--reset-rate", type=float, default=0.01)
    parser.add_argument("--read-rate", type=float, default=0.6)
    parser.add_argument("--jitter", type=float, default=0.03)
    args = parser.parse_args()

    p = EqParams(lanes=args.lanes, ntaps=args.ntaps, t_max=args.t_max, m_max=args.m_max)
    rng = random.Random(args.seed)
    stim = Stimulus(p, rng)
    if args.mode == "directed":
        directed(p, stim, rng)
    else:
        stim.reset(3)
        stim.jitter = args.jitter
        random_traffic(p, stim, rng, args.cycles, args.reset_rate)
    words, initial, bank_writes, reads, exp = model(p, stim, rng, args.read_rate)
    args.build.mkdir(parents=True, exist_ok=True)
    write(p, args.build, stim, words, initial, bank_writes, reads, exp)


if __name__ == "__main__":
    main()
