import os
from dataclasses import dataclass
from types import SimpleNamespace

import numpy as np

import eqref
from refmodel import parse_framing

REASON_NONE, REASON_QUALITY, REASON_SHORT, REASON_BUSY = 0, 1, 2, 3
KIND_NEW, KIND_STORED, KIND_IDENTITY = 0, 1, 2
REASON_NAMES = ["none", "quality", "short", "busy"]
KIND_NAMES = ["new", "stored", "identity"]

ST_FRAMING, ST_TRUNC, ST_FB_QUALITY, ST_FB_SHORT, ST_FB_BUSY, ST_FB_IDENTITY, ST_SEQ_ERR = range(7)
STATUS_MASK = 0x7F

COUNTERS = ["BURSTS", "SOLVED", "FB_QUALITY", "FB_SHORT", "FB_BUSY", "FB_IDENTITY", "FRAMING_ERR", "TRUNCATED"]
COUNTER_BASE = 0x100
MASK32 = 0xFFFFFFFF

# Counter and STATUS events are tied to the cycle of their cause (first beat, discarded
# beat, set choice) but not to the cycle in which the register shows them, so a read this
# close to an event is not checked.
EVENT_WINDOW = 8

# cycles the testbench runs past the last expected event
TAIL_CYCLES = 64

NEVER = -(10 ** 9)
UNTIL_RELEASE = 10 ** 12


class ModelError(Exception):
    pass


# stimulus

@dataclass
class Stim:
    rst_n: list
    valid: list
    last: list
    start: list
    src: list
    lanes: list
    beats: list

    @classmethod
    def idle(cls, cycles):
        return cls([1] * cycles, [0] * cycles, [0] * cycles, [0] * cycles, [0] * cycles,
                   [0] * cycles, [None] * cycles)

    def __len__(self):
        return len(self.rst_n)

    def extend(self, cycles):
        for name in ("valid", "last", "start", "src", "lanes"):
            getattr(self, name).extend([0] * cycles)
        self.rst_n.extend([1] * cycles)
        self.beats.extend([None] * cycles)

    def beat(self, cycle, samples, start=0, src=0, last=0, lanes=0):
        if cycle >= len(self):
            self.extend(cycle + 1 - len(self))
        self.valid[cycle], self.start[cycle], self.src[cycle] = 1, int(start), int(src)
        self.last[cycle], self.lanes[cycle] = int(last), int(lanes)
        self.beats[cycle] = np.asarray(samples, dtype=np.int64)

    def tuser(self, p, cycle):
        return p.pack_tuser(self.start[cycle], self.src[cycle], self.lanes[cycle])


@dataclass
class Access:
    cycle: int
    write: int
    addr: int
    data: int = 0
    # filled by the model
    err: int = 0
    rdata: object = None


# packing

HEX = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def beats_hex(beats):
    # beats (count, 4, lanes) of XI, XQ, YI, YQ, Y lane LANES-1 leftmost
    beats = np.asarray(beats, dtype=np.int64)
    count = beats.shape[0]
    words = ((beats[:, 1::2, :] & 0x3FF) << 10) | (beats[:, 0::2, :] & 0x3FF)
    words = words[:, ::-1, ::-1].reshape(count, -1)
    digits = (words[..., None] >> np.array([16, 12, 8, 4, 0])) & 0xF
    return [row.tobytes().decode() for row in HEX[digits].reshape(count, -1)]


def set_to_words(p, taps):
    value = 0
    for index, tap in enumerate(taps):
        value |= (int(tap) & ((1 << p.w_tap) - 1)) << (p.w_tap * index)
    return [(value >> (32 * word)) & MASK32 for word in range(p.tap_words)]


def words_to_set(p, words):
    value = sum(int(word) << (32 * index) for index, word in enumerate(words))
    taps = []
    for index in range(p.ntaps_all):
        tap = (value >> (p.w_tap * index)) & ((1 << p.w_tap) - 1)
        taps.append(tap - (1 << p.w_tap) if tap >> (p.w_tap - 1) else tap)
    return taps


# job schedule

# bursts of one reset segment in burst order, each a dict of c (first beat), t, m, length
# (valid symbols) and last (cycle of the last beat it holds), give per burst a dict of
# admitted, slot, eligible, start, drop, release and decided, None where there is no such
# event
def schedule(p, bursts):
    out = [dict(admitted=False, slot=None, eligible=None, start=None, drop=None, release=None, decided=None,
                overtook=False) for _ in bursts]
    if not bursts:
        return out
    free_from = [NEVER] * p.eq_slots
    waiting = []
    busy_until = NEVER
    arrivals = {b["c"]: k for k, b in enumerate(bursts)}
    assert len(arrivals) == len(bursts)
    first = bursts[0]["c"]
    horizon = bursts[-1]["c"] + p.eq_delay_limit + 1

    for x in range(first, horizon + 1):
        # The job that starts is the oldest eligible one, which is the oldest in burst order
        # unless T changes between bursts. A job dropped in cycle x is still the oldest
        # eligible job of cycle x, so no other job starts in that cycle.
        eligible = [k for k in waiting if out[k]["eligible"] <= x]
        oldest = eligible[0] if eligible else None
        for k in eligible:
            burst = bursts[k]
            if (x - burst["c"]) + p.acq_cycles(burst["t"], burst["m"]) > p.eq_delay_limit:
                out[k]["drop"] = x
                out[k]["release"] = x + 1
                free_from[out[k]["slot"]] = x + 1
                waiting.remove(k)
        if oldest is not None and oldest in waiting and busy_until <= x:
            burst = bursts[oldest]
            acq = p.acq_cycles(burst["t"], burst["m"])
            out[oldest]["start"] = x
            out[oldest]["overtook"] = any(k < oldest for k in waiting)
            out[oldest]["decided"] = x + acq
            out[oldest]["release"] = x + acq
            free_from[out[oldest]["slot"]] = x + acq
            busy_until = x + acq
            waiting.remove(oldest)

        # admission at the first beat
        k = arrivals.get(x)
        if k is None:
            continue
        burst = bursts[k]
        free = [slot for slot in range(p.eq_slots) if free_from[slot] <= x]
        if not free:
            continue
        slot = free[0]
        out[k]["admitted"] = True
        out[k]["slot"] = slot
        if burst["length"] < burst["t"]:
            out[k]["release"] = burst["last"] + 3
            free_from[slot] = burst["last"] + 3
        else:
            out[k]["eligible"] = x + burst["t"] // p.lanes + 3
            free_from[slot] = UNTIL_RELEASE
            waiting.append(k)
    return out


# registers

class Registers:
    def __init__(self, p):
        self.p = p
        self.window = [0] * p.tap_words
        self.window_known = [False] * p.tap_words
        self.train = [[0] * p.train_words for _ in range(2)]
        self.train_known = [[False] * p.train_words for _ in range(2)]
        self.table = [None] * p.srcs
        self.reset()

    def reset(self):
        p = self.p
        self.t, self.m = p.t_reset, p.eq_m_reset
        self.amp, self.lam, self.thr, self.bank = p.amp_reset, p.lambda_reset, p.eq_thr_reset, 0
        self.status = 0
        self.irq_en = 0
        self.tbl_cmd = 0
        self.tbl_status = 0
        self.counters = [0] * len(COUNTERS)
        self.valid = [False] * p.srcs

    def cfg(self):
        return {"t": self.t, "m": self.m, "amp": self.amp, "lam": self.lam, "thr": self.thr, "bank": self.bank}

    def count(self, name):
        index = COUNTERS.index(name)
        self.counters[index] = (self.counters[index] + 1) & MASK32

    def decode(self, addr):
        p = self.p
        # unaligned addresses are taken as unmapped
        if addr & 3:
            return None, 0
        if 0x400 <= addr < 0x400 + 4 * p.tap_words:
            return "win", (addr - 0x400) >> 2
        for bank in range(2):
            base = 0x800 + 0x200 * bank
            if base <= addr < base + 4 * p.train_words:
                return "train", (bank, (addr - base) >> 2)
        if COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTERS):
            return "counter", (addr - COUNTER_BASE) >> 2
        names = {0x000: "id", 0x004: "params", 0x008: "train_cfg", 0x00C: "amp", 0x010: "lambda",
                 0x014: "thr", 0x018: "bank", 0x020: "status", 0x024: "irq_en", 0x080: "tbl_cmd",
                 0x084: "tbl_status"}
        return names.get(addr), 0

    # a write that sets a reserved bit is taken as illegal, as in the carrier recovery
    def write(self, addr, data):
        p = self.p
        kind, index = self.decode(addr)
        data &= MASK32
        if kind == "train_cfg":
            t, m = data & 0xFFFF, (data >> 16) & 0x1F
            if data >> 21 or t % p.t_step or not p.t_min <= t <= p.t_max or not 1 <= m <= p.m_max:
                return 1
            self.t, self.m = t, m
        elif kind == "amp":
            if data >> p.amp_w or data == 0:
                return 1
            self.amp = data
        elif kind == "lambda":
            if data >> p.lambda_w:
                return 1
            self.lam = data
        elif kind == "thr":
            if data >> p.eq_thr_w:
                return 1
            self.thr = data
        elif kind == "bank":
            if data >> 1:
                return 1
            self.bank = data
        elif kind == "status":
            if data & ~STATUS_MASK:
                return 1
            self.status &= ~data
        elif kind == "irq_en":
            if data & ~STATUS_MASK:
                return 1
            self.irq_en = data
        elif kind == "tbl_cmd":
            if data >> 10 or (data >> 8) & 3 == 0:
                return 1
            self.tbl_cmd = data
            self.table_command((data >> 8) & 3, data & 0xFF)
        elif kind == "win":
            self.window[index] = data
            self.window_known[index] = True
        elif kind == "train":
            bank, word = index
            self.train[bank][word] = data
            self.train_known[bank][word] = True
        else:
            return 1
        return 0

    def table_command(self, op, src):
        p = self.p
        if op == 1:
            self.tbl_status = int(self.valid[src])
            if self.valid[src]:
                words, known = self.table[src]
            else:
                words, known = set_to_words(p, eqref.identity_set(p.ntaps)), True
            self.window = list(words)
            self.window_known = [known] * p.tap_words
        elif op == 2:
            self.table[src] = (list(self.window), all(self.window_known))
            self.valid[src] = True
        elif op == 3:
            self.valid[src] = False

    # returns data, err, known
    def read(self, addr):
        p = self.p
        kind, index = self.decode(addr)
        if kind is None:
            return 0, 1, True
        if kind == "win":
            return self.window[index], 0, self.window_known[index]
        if kind == "train":
            bank, word = index
            return self.train[bank][word], 0, self.train_known[bank][word]
        if kind == "counter":
            return self.counters[index], 0, True
        value = {"id": p.id_value, "params": p.params_value(), "train_cfg": self.t | (self.m << 16),
                 "amp": self.amp, "lambda": self.lam, "thr": self.thr, "bank": self.bank,
                 "status": self.status, "irq_en": self.irq_en, "tbl_cmd": self.tbl_cmd,
                 "tbl_status": self.tbl_status}[kind]
        return value, 0, True

    def bank_snapshot(self, bank):
        return list(self.train[bank]), list(self.train_known[bank])


def bank_nibbles(words, t):
    return [(words[k // 8] >> (4 * (k % 8))) & 0xF for k in range(t)]


# block model

class EqModel:
    def __init__(self, p, stim, apb):
        self.p = p
        self.stim = stim
        self.apb = apb
        self.warnings = []
        self.status_clears = []

    def run(self):
        p, stim = self.p, self.stim
        cycles = len(stim)
        self.resets = self.reset_spans()
        sc = SimpleNamespace(rst_n=stim.rst_n, tvalid=stim.valid, tlast=stim.last,
                             tuser=[stim.tuser(p, k) for k in range(cycles)],
                             beat_ref=list(range(cycles)), beat_store=None)
        bursts, framing, truncations, _, segments = parse_framing(p, sc)
        self.bursts, self.framing, self.truncations = bursts, framing, truncations
        self.check_apb()

        # sequence numbers, samples, end of each burst's segment
        counts = {}
        for burst in bursts:
            burst.seq = counts.get(burst.segment, 0) % (1 << p.seq_w)
            counts[burst.segment] = counts.get(burst.segment, 0) + 1
            burst.cut_at = self.resets[burst.segment][0] if burst.segment < len(self.resets) else None
            beats = np.stack([self.samples(c) for c in burst.beat_cycles])
            burst.length = (len(burst.beat_cycles) - 1) * p.lanes + burst.last_lanes
            burst.x = beats.transpose(1, 0, 2).reshape(4, -1)[:, :burst.length]
            burst.last_cycle = burst.beat_cycles[-1]

        self.capture(bursts)

        # schedule by segment, cut at the next reset
        for segment in range(segments + 1):
            members = [b for b in bursts if b.segment == segment]
            plan = schedule(p, [{"c": b.t0, "t": b.cfg["t"], "m": b.cfg["m"], "length": b.length,
                                 "last": b.last_cycle} for b in members])
            for burst, entry in zip(members, plan):
                burst.plan = entry
                if entry["overtook"]:
                    self.warnings.append(f"the job of the burst at {burst.t0} starts ahead of an older "
                                         "burst's job, which is not yet eligible")
        for burst in bursts:
            self.job(burst)

        self.events()
        self.outputs()
        return self

    # stimulus helpers

    def reset_spans(self):
        spans, start = [], None
        for cycle, level in enumerate(self.stim.rst_n):
            if not level and start is None:
                start = cycle
            elif level and start is not None:
                spans.append((start, cycle - 1))
                start = None
        if start is not None:
            spans.append((start, len(self.stim) - 1))
        return spans

    def in_reset(self, cycle):
        return cycle < len(self.stim) and not self.stim.rst_n[cycle]

    def samples(self, cycle):
        beat = self.stim.beats[cycle]
        if beat is None:
            return np.zeros((4, self.p.lanes), dtype=np.int64)
        return np.asarray(beat, dtype=np.int64).reshape(4, self.p.lanes)

    def cut(self, burst, cycle):
        return burst.cut_at is not None and cycle >= burst.cut_at

    # The reset is synchronous and clears the control state at the end of its first cycle, so
    # a job that is due in that cycle still starts there and is then not resumed.
    def start_cut(self, burst, cycle):
        return burst.cut_at is not None and cycle > burst.cut_at

    def check_apb(self):
        previous = None
        for access in self.apb:
            access.done = access.cycle + 1
            if previous is not None:
                gap = 8 if previous.write and previous.addr == 0x080 else 2
                if access.cycle < previous.cycle + gap:
                    raise ModelError(f"APB access at {access.cycle} starts before the access at "
                                     f"{previous.cycle} has completed")
            if self.in_reset(access.cycle) or self.in_reset(access.done):
                raise ModelError(f"APB access at {access.cycle} meets a reset")
            if access.cycle < 0 or access.addr >> 12:
                raise ModelError(f"APB access at {access.cycle} to 0x{access.addr:x} out of range")
            previous = access

    # settings and training at each first beat: a write that completes in cycle a is seen
    # from a first beat in cycle a + 1
    def capture(self, bursts):
        p = self.p
        regs = Registers(p)
        timeline = [(low, 0, None) for low, _ in self.resets]
        timeline += [(b.t0, 1, b) for b in bursts]
        timeline += [(a.done, 2, a) for a in self.apb if a.write]
        timeline.sort(key=lambda e: (e[0], e[1]))
        for _, kind, item in timeline:
            if kind == 0:
                regs.reset()
            elif kind == 1:
                item.cfg = regs.cfg()
                item.bank_words, item.bank_known = regs.bank_snapshot(regs.bank)
            else:
                regs.write(item.addr, item.data)

    def job(self, burst):
        p = self.p
        plan = burst.plan
        started = plan["start"] is not None and not self.start_cut(burst, plan["start"])
        burst.started = started
        burst.ran = started and not self.cut(burst, plan["decided"])
        burst.short = burst.length < burst.cfg["t"] + p.half
        burst.w, burst.quality, burst.fit_ok, burst.taps = 0, 0, False, None
        if not burst.ran:
            return
        if not all(burst.bank_known[:burst.cfg["t"] // 8]):
            raise ModelError(f"burst at {burst.t0} trains against training memory never written")
        cfg = burst.cfg
        d = eqref.ref_to_d(bank_nibbles(burst.bank_words, cfg["t"]))
        result = eqref.solve_job(burst.x[:, :cfg["t"]], d, cfg["t"], cfg["m"], cfg["amp"], cfg["lam"],
                                 cfg["thr"], p.ntaps)
        burst.w, burst.quality, burst.fit_ok, burst.taps = (result["w"], result["quality"], result["fit_ok"],
                                                           result["taps"])

    # counters, STATUS, table and APB accesses in cycle order
    def events(self):
        p = self.p
        queue = []
        for low, _ in self.resets:
            queue.append((low, 0, "reset", None))
        for burst in self.bursts:
            queue.append((burst.t0, 1, "first", burst))
            choice = burst.t0 + p.eq_delay_limit
            burst.choice = choice
            if not self.cut(burst, choice):
                queue.append((choice, 1, "choice", burst))
        for cycle in self.framing:
            queue.append((cycle, 1, "framing", None))
        for cycle, burst in self.truncations:
            if not burst.cut_by_reset and not self.in_reset(cycle):
                queue.append((cycle, 1, "trunc", burst))
        for access in self.apb:
            queue.append((access.done, 2, "apb", access))
        queue.sort(key=lambda e: (e[0], e[1]))

        # events of each counter and STATUS bit, for the read windows
        self.counter_events = {name: [] for name in COUNTERS}
        self.status_events = {bit: [] for bit in range(7)}
        self.segment_starts = [0] + [high + 1 for _, high in self.resets]

        regs = Registers(p)
        self.regs = regs
        self.irq_changes = []
        level = 0
        for cycle, _, kind, item in queue:
            if kind == "reset":
                regs.reset()
            elif kind == "first":
                regs.count("BURSTS")
                self.counter_events["BURSTS"].append(cycle)
            elif kind == "framing":
                self.event(regs, cycle, "FRAMING_ERR", ST_FRAMING)
            elif kind == "trunc":
                self.event(regs, cycle, "TRUNCATED", ST_TRUNC)
            elif kind == "choice":
                self.choose(regs, cycle, item)
            else:
                self.access(regs, cycle, item)
            if int(regs.status & regs.irq_en != 0) != level:
                level ^= 1
                self.irq_changes.append((cycle, level))
        self.resolve_reads()

    def event(self, regs, cycle, counter, bit):
        if counter is not None:
            regs.count(counter)
            self.counter_events[counter].append(cycle)
        if bit is not None:
            regs.status |= 1 << bit
            self.status_events[bit].append(cycle)

    def choose(self, regs, cycle, burst):
        p = self.p
        src = burst.src
        for access in self.apb:
            if access.write and access.addr == 0x080 and access.data & 0xFF == src and \
                    abs(access.cycle - cycle) < p.dec_lead + 4:
                raise ModelError(f"table command at {access.cycle} meets the set choice of the burst "
                                 f"at {burst.t0} on entry {src}")
        burst.chosen = True
        burst.reliable = burst.plan["admitted"] and burst.ran and not burst.short and burst.fit_ok
        if burst.reliable:
            burst.reason, burst.kind = REASON_NONE, KIND_NEW
            burst.applied = list(burst.taps)
            regs.table[src] = (set_to_words(p, burst.taps), True)
            regs.valid[src] = True
            self.event(regs, cycle, "SOLVED", None)
        else:
            if burst.short:
                burst.reason = REASON_SHORT
            elif not burst.ran:
                burst.reason = REASON_BUSY
            else:
                burst.reason = REASON_QUALITY
            if regs.valid[src]:
                words, known = regs.table[src]
                if not known:
                    raise ModelError(f"burst at {burst.t0} applies table entry {src} written from an "
                                     "unwritten tap window")
                burst.kind = KIND_STORED
                burst.applied = words_to_set(p, words)
            else:
                burst.kind = KIND_IDENTITY
                burst.applied = eqref.identity_set(p.ntaps)
            name = {REASON_QUALITY: "FB_QUALITY", REASON_SHORT: "FB_SHORT", REASON_BUSY: "FB_BUSY"}[burst.reason]
            self.event(regs, cycle, name, {REASON_QUALITY: ST_FB_QUALITY, REASON_SHORT: ST_FB_SHORT,
                                           REASON_BUSY: ST_FB_BUSY}[burst.reason])
            if burst.kind == KIND_IDENTITY:
                self.event(regs, cycle, "FB_IDENTITY", ST_FB_IDENTITY)

    def access(self, regs, cycle, access):
        if access.write:
            kind, _ = regs.decode(access.addr)
            before = regs.status
            access.err = regs.write(access.addr, access.data)
            access.rdata = None
            if kind == "status" and not access.err:
                access.cleared = before & access.data
                self.status_clears.append((cycle, access.data & STATUS_MASK))
            return
        data, access.err, known = regs.read(access.addr)
        access.rdata = data if known else None
        access.kind = regs.decode(access.addr)

    def resolve_reads(self):
        # counters and STATUS near their events are not checked
        for access in self.apb:
            if access.write or access.rdata is None:
                continue
            kind, index = access.kind
            cycle = access.done
            if kind == "counter":
                if self.near(self.counter_events[COUNTERS[index]], cycle):
                    access.rdata = None
            elif kind == "status":
                if self.status_uncertain(cycle):
                    access.rdata = None

    def segment_of(self, cycle):
        return sum(1 for start in self.segment_starts[1:] if start <= cycle)

    def near(self, events, cycle):
        segment = self.segment_of(cycle)
        return any(abs(e - cycle) <= EVENT_WINDOW and self.segment_of(e) == segment for e in events)

    def status_uncertain(self, cycle):
        # a bit is open when a setting event lies near the read, or near a W1C clear of that
        # bit that is the last clear before the read
        segment = self.segment_of(cycle)
        for bit, events in self.status_events.items():
            events = [e for e in events if self.segment_of(e) == segment]
            if any(abs(e - cycle) <= EVENT_WINDOW for e in events):
                return True
            clears = [c for c, mask in self.status_clears if mask >> bit & 1 and c < cycle and
                      self.segment_of(c) == segment]
            if clears and any(abs(e - clears[-1]) <= EVENT_WINDOW for e in events) and \
                    not any(clears[-1] + EVENT_WINDOW < e < cycle for e in events):
                return True
        return False

    # expected output
    def outputs(self):
        p = self.p
        self.out = []
        self.records = []
        for burst in self.bursts:
            if not getattr(burst, "chosen", False):
                continue
            y = eqref.fir(burst.x, burst.applied, p.ntaps)
            count = len(burst.beat_cycles)
            padded = np.zeros((4, count * p.lanes), dtype=np.int64)
            padded[:, :burst.length] = y
            beats = padded.reshape(4, count, p.lanes).transpose(1, 0, 2)
            data = beats_hex(beats)
            burst.record = p.pack_record({"seq": burst.seq, "src": burst.src, "reason": burst.reason,
                                          "kind": burst.kind, "quality": burst.quality if burst.ran else 0,
                                          "step": burst.w if burst.ran else 0})
            for index, cycle in enumerate(burst.beat_cycles):
                out_cycle = cycle + p.eq_latency
                if self.cut(burst, out_cycle) or self.in_reset(out_cycle):
                    break
                last = int(index == count - 1)
                user = p.pack_tuser(int(index == 0), burst.src, burst.last_lanes if last else 0)
                self.out.append((out_cycle, last, user, data[index]))
                if index == 0:
                    self.records.append((out_cycle, burst.record))
        self.out.sort()
        self.records.sort()

    def jobs(self):
        starts = [(b.plan["start"], b.seq) for b in self.bursts
                  if b.plan["start"] is not None and not self.start_cut(b, b.plan["start"])]
        return sorted(starts)

    # vector files
    def write(self, out_dir):
        p = self.p
        os.makedirs(out_dir, exist_ok=True)
        user_digits = -(-p.tuser_in_w // 4)
        rec_digits = p.eq_rec_w // 4
        stim = self.stim
        zero = "0" * (p.beat_w // 4)
        valid_cycles = [k for k in range(len(stim)) if stim.valid[k]]
        data = dict(zip(valid_cycles, beats_hex(np.stack([self.samples(k) for k in valid_cycles]))))\
            if valid_cycles else {}
        with open(os.path.join(out_dir, "stim.txt"), "w") as handle:
            for k in range(len(stim)):
                handle.write(f"{stim.rst_n[k]} {stim.valid[k]} {stim.last[k]} {stim.tuser(p, k):0{user_digits}x} "
                             f"{data.get(k, zero)}\n")
        with open(os.path.join(out_dir, "apb.txt"), "w") as handle:
            for a in self.apb:
                expected = "x" if a.write or a.rdata is None else f"{a.rdata:08x}"
                handle.write(f"{a.cycle} {int(a.write)} {a.addr:03x} {a.data & MASK32:08x} {a.err} {expected}\n")
        with open(os.path.join(out_dir, "exp_out.txt"), "w") as handle:
            for cycle, last, user, beat in self.out:
                handle.write(f"{cycle} {last} {user:0{user_digits}x} {beat}\n")
        with open(os.path.join(out_dir, "exp_rec.txt"), "w") as handle:
            for cycle, record in self.records:
                handle.write(f"{cycle} {record:0{rec_digits}x}\n")
        with open(os.path.join(out_dir, "exp_jobs.txt"), "w") as handle:
            for cycle, seq in self.jobs():
                handle.write(f"{cycle} {seq}\n")
        # o_irq follows STATUS, whose event cycles are open, so its changes are not listed
        open(os.path.join(out_dir, "exp_irq.txt"), "w").close()
        with open(os.path.join(out_dir, "cycles.txt"), "w") as handle:
            handle.write(f"{self.cycle_count()}\n")
        with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
            handle.write(self.summary())

    def cycle_count(self):
        p = self.p
        last = [len(self.stim)]
        last += [cycle for cycle, *_ in self.out[-1:]]
        last += [a.done + 7 for a in self.apb]
        last += [b.choice for b in self.bursts if not self.cut(b, b.choice)]
        last += [b.t0 + p.eq_latency for b in self.bursts]
        return max(last) + TAIL_CYCLES

    def summary(self):
        p = self.p
        lines = [f"lanes {p.lanes} ntaps {p.ntaps} t_max {p.t_max} m_max {p.m_max} latency {p.eq_latency} "
                 f"delay_limit {p.eq_delay_limit}",
                 "seq src c length trunc admitted slot start decided drop reason kind quality step fit "
                 "T M amp lambda thr bank"]
        for b in self.bursts:
            plan = b.plan
            cut = " cut_by_reset" if b.cut_at is not None and b.cut_at <= b.choice else ""
            if not getattr(b, "chosen", False):
                lines.append(f"{b.seq} {b.src} {b.t0} {b.length} {int(b.truncated)} - - - - - - - - - - "
                             f"{cut.strip()}")
                continue
            start = plan["start"] if b.started else "-"
            decided = plan["decided"] if b.started else "-"
            cfg = b.cfg
            lines.append(
                f"{b.seq} {b.src} {b.t0} {b.length} {int(b.truncated)} {int(plan['admitted'])} "
                f"{'-' if plan['slot'] is None else plan['slot']} {start} {decided} "
                f"{'-' if plan['drop'] is None else plan['drop']} {REASON_NAMES[b.reason]} {KIND_NAMES[b.kind]} "
                f"{b.quality if b.ran else 0} {b.w if b.ran else 0} {int(b.fit_ok)} "
                f"{cfg['t']} {cfg['m']} {cfg['amp']} {cfg['lam']} {cfg['thr']} {cfg['bank']}{cut}")
        lines.append(f"framing errors at {self.framing}")
        lines.append(f"truncations at {[c for c, b in self.truncations if not b.cut_by_reset]}")
        lines.append(f"resets {self.resets}")
        lines.append(f"o_irq changes at the cycles of their causes, not checked: {self.irq_changes}")
        unchecked = sum(1 for a in self.apb if not a.write and a.rdata is None)
        lines.append(f"reads not checked {unchecked} of {sum(1 for a in self.apb if not a.write)}")
        lines += [f"warning: {w}" for w in self.warnings]
        return "\n".join(lines) + "\n"


def write_vectors(p, stim, apb, out_dir):
    model = EqModel(p, stim, apb).run()
    model.write(out_dir)
    return model
