import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import trref  # noqa: E402
from trref import wrap_int  # noqa: E402

ADDR_ID = 0x000
ADDR_PARAMS = 0x004
ADDR_THR = 0x008
ADDR_LEVEL = 0x00C
ADDR_SMOOTH = 0x010
ADDR_PAT_COMMIT = 0x014
ADDR_TIME = 0x018
ADDR_STATUS = 0x020
ADDR_IRQ_EN = 0x024
ADDR_COUNTERS = 0x100
ADDR_PATTERN = 0x400
COUNTERS = ["grants", "range", "late", "order", "overlap", "found", "not_found", "limit", "gaps"]
STATUS_EVENTS = ["range", "late", "order", "overlap", "not_found", "limit", "gaps"]

# a read within this many cycles of the last cycle an event may take may show it or not
SETTLE = 8
EVENT_LAG = 4
IRQ_LAG = 2


class ModelError(Exception):
    pass


@dataclass
class Access:
    cycle: int
    write: bool
    addr: int
    data: int = 0
    strb: int = 0xF


@dataclass
class Grant:
    cycle: int
    src: int
    start: int
    length: int
    half: int

    def word(self):
        return ((self.src & 0xFF) | ((self.start & 0xFFFFFFFF) << 8) | ((self.length & 0xFFFF) << 40)
                | ((self.half & 0xFF) << 56))


@dataclass
class Stim:
    """cycle-level stimulus: reset, input stream and its gaps, grants offered and APB accesses"""
    p: object
    rst_n: np.ndarray
    valid: np.ndarray
    samples: np.ndarray
    grants: list = field(default_factory=list)
    apb: list = field(default_factory=list)

    @property
    def cycles(self):
        return len(self.rst_n)

    @classmethod
    def make(cls, p, cycles, samples=None, reset_cycles=4):
        rst_n = np.ones(cycles, dtype=np.int64)
        rst_n[:reset_cycles] = 0
        valid = np.ones(cycles, dtype=np.int64)
        if samples is None:
            samples = np.zeros((4, cycles * p.spb), dtype=np.int64)
        return cls(p, rst_n, valid, samples)

    def beat(self, cycle):
        if not self.valid[cycle]:
            return np.zeros((4, self.p.spb), dtype=np.int64)
        return self.samples[:, cycle * self.p.spb:(cycle + 1) * self.p.spb]


@dataclass
class Event:
    kind: str
    early: int
    late: int


class Expect:
    def __init__(self, cycles):
        self.tready = [None] * cycles
        self.irq = [None] * cycles
        self.check = [True] * cycles
        self.g_valid = [0] * cycles
        self.g_data = [0] * cycles
        self.out = {}
        self.srec = {}
        self.erec = {}
        self.apb = []


class Model:
    def __init__(self, stim):
        self.stim = stim
        self.p = stim.p
        self.table = trref.coef_table(self.p)
        self.bursts = []
        self.refused = []

    # configuration and its reset
    def reset_state(self):
        p = self.p
        self.queue = []
        self.prev = None
        self.seq = 0
        self.thr = p.thr_reset
        self.level = p.level_reset
        self.half = p.h_reset
        self.irq_en = 0
        self.irq_en_cycle = -100
        self.pattern_buf = [0] * p.pat_words
        self.pattern = [0] * p.pat_words
        self.events = []
        self.clears = {name: [] for name in STATUS_EVENTS}

    def run(self):
        p = self.p
        stim = self.stim
        cycles = stim.cycles
        exp = Expect(cycles)
        self.exp = exp
        self.reset_state()
        r0 = None
        in_reset = False
        pending = sorted(stim.grants, key=lambda g: g.cycle)
        gsrc = 0
        apb = sorted(stim.apb, key=lambda a: a.cycle)
        for i in range(1, len(apb)):
            if apb[i].cycle < apb[i - 1].cycle + 2:
                raise ModelError(f"APB accesses at {apb[i - 1].cycle} and {apb[i].cycle} overlap")
        apb_at = {a.cycle + 1: a for a in apb}
        eff = stim.samples.copy()
        for c in range(cycles):
            if not stim.valid[c]:
                eff[:, c * p.spb:(c + 1) * p.spb] = 0
        self.eff = eff
        self.epochs = []

        for c in range(cycles):
            if not stim.rst_n[c]:
                if not in_reset:
                    exp.check[c] = False
                    self.drop_after(c)
                in_reset = True
                r0 = None
                self.reset_state()
                exp.tready[c] = None if not exp.check[c] else 0
                exp.irq[c] = None if not exp.check[c] else 0
                if c in apb_at or (c + 1) in apb_at:
                    raise ModelError(f"APB access meets the reset at cycle {c}")
                while gsrc < len(pending) and pending[gsrc].cycle <= c:
                    gsrc += 1
                continue
            first = in_reset or c == 0
            if first:
                if not in_reset:
                    raise ModelError("the stimulus must begin in reset")
                r0 = c
                self.epochs.append(c)
            in_reset = False
            self.r0 = r0
            b = c - r0

            # gaps
            if not stim.valid[c]:
                self.events.append(Event("gaps", c, c + EVENT_LAG))

            # windows start at their span's first beat
            for entry in self.queue:
                if entry["fb_abs"] == b and not entry.get("captured"):
                    entry["captured"] = True
                    self.capture(entry, c)

            # grant queue occupancy
            held = sum(1 for e in self.queue if e["accept"] < c and e["leave"] >= c)
            ready = 0 if first else int(held < p.grants)
            exp.tready[c] = ready
            if gsrc < len(pending) and pending[gsrc].cycle <= c:
                g = pending[gsrc]
                exp.g_valid[c] = 1
                exp.g_data[c] = g.word()
                if ready:
                    gsrc += 1
                    self.take(g, c, b)
            self.queue = [e for e in self.queue if e["leave"] >= c]

            # apb access phase
            if c in apb_at:
                self.access(apb_at[c], c)

            exp.irq[c] = self.irq_value(c)
        if gsrc < len(pending):
            raise ModelError(f"{len(pending) - gsrc} grants never taken")
        for b in self.bursts:
            if b.get("dropped"):
                continue
            last = b["out_cycles"][-1]
            if last >= cycles:
                raise ModelError(f"burst {b['seq']} leaves at cycle {last}, past the stimulus")
        return exp

    # grants
    def take(self, g, c, now):
        p = self.p
        mask = (1 << p.beat_idx_w) - 1
        fb = ((g.start - g.half - 2) & 0xFFFFFFFF) >> p.lane_shift
        lb = ((((g.start + g.half + 4) & 0xFFFFFFFF) >> p.lane_shift) + -(-g.length // p.lanes)) & mask
        reason = None
        if g.length < p.l_min or g.half < 1 or g.half > p.w_max:
            reason = "range"
        elif wrap_int(fb - now, p.beat_idx_w) < p.grant_lead:
            reason = "late"
        elif self.prev is not None and wrap_int(g.start - self.prev[0], 32) <= 0:
            reason = "order"
        elif self.prev is not None and wrap_int(fb - self.prev[1], p.beat_idx_w) < p.span_gap:
            reason = "overlap"
        if reason:
            self.events.append(Event(reason, c, c + EVENT_LAG))
            self.refused.append(dict(cycle=c, reason=reason, grant=g))
            return
        self.events.append(Event("grants", c, c + EVENT_LAG))
        fb_abs = now + wrap_int(fb - now, p.beat_idx_w)
        entry = dict(seq=self.seq, grant=g, fb=fb, lb=lb, fb_abs=fb_abs, accept=c,
                     leave=self.r0 + fb_abs + 1, epoch=self.r0)
        self.seq = (self.seq + 1) % (1 << p.seq_w)
        self.prev = (g.start, lb)
        self.queue.append(entry)

    def capture(self, entry, c):
        p = self.p
        g = entry["grant"]
        nibbles = trref.words_to_nibbles(self.pattern, p.d)
        r = self.eff[:, entry["epoch"] * p.spb:]
        res = trref.burst(p, r, g.start, g.half, g.length, nibbles, self.thr, self.level, self.half,
                          self.table)
        res.update(seq=entry["seq"], src=g.src, grant=g, thr=self.thr, level=self.level,
                   half=self.half, capture=c, epoch=entry["epoch"], pattern=list(self.pattern))
        res["out_cycles"] = [entry["epoch"] + res["g0"] + j + p.latency for j in range(res["beats"])]
        self.bursts.append(res)
        self.schedule(res)

    def schedule(self, res):
        p = self.p
        exp = self.exp
        count = res["beats"]
        srec = p.pack_srec(dict(seq=res["seq"], src=res["src"], found=int(res["found"]),
                                offset=res["offset"], phase=res["phi"][0], metric=res["metric"],
                                energy=res["energy"], gain=res["gain"]))
        erec = p.pack_erec(dict(seq=res["seq"], src=res["src"], drift=res["drift"],
                                limit=int(res["limit"])))
        res["srec"], res["erec"] = srec, erec
        for j, cyc in enumerate(res["out_cycles"]):
            if cyc in exp.out:
                raise ModelError(f"two bursts leave in cycle {cyc}")
            lanes = p.lanes if j < count - 1 else res["length"] - (count - 1) * p.lanes
            tuser = p.pack_tuser(int(j == 0), res["src"], lanes)
            exp.out[cyc] = (tuser, int(j == count - 1), pack_beat(p, res["out"][j]), res["seq"])
            if j == 0:
                exp.srec[cyc] = srec
            if j == count - 1:
                exp.erec[cyc] = erec
        first, last = res["out_cycles"][0], res["out_cycles"][-1]
        self.events.append(Event("found" if res["found"] else "not_found", res["capture"], first))
        if res["limit"]:
            self.events.append(Event("limit", last, last))

    def drop_after(self, c):
        exp = self.exp
        for table in (exp.out, exp.srec, exp.erec):
            for cyc in [k for k in table if k >= c]:
                del table[cyc]
        for b in self.bursts:
            if b["out_cycles"][-1] >= c and not b.get("dropped"):
                b["dropped"] = True
                b["dropped_from"] = c

    # registers
    def status_bit(self, name, r):
        """1, 0 or None (either) for STATUS bit name as seen at cycle r"""
        clear = max([w for w in self.clears[name] if w < r], default=None)
        value = 0
        for ev in self.events:
            if ev.kind != name or ev.early > r:
                continue
            seen_by = ev.late + SETTLE
            if clear is not None and seen_by < clear:
                continue
            if (clear is None or ev.early >= clear) and seen_by < r:
                return 1
            value = None
        return value

    def status_value(self, r):
        value, mask = 0, 0
        for bit, name in enumerate(STATUS_EVENTS):
            v = self.status_bit(name, r)
            if v is not None:
                mask |= 1 << bit
                value |= v << bit
        return value, mask

    def counter_range(self, name, r):
        lo = sum(1 for ev in self.events if ev.kind == name and ev.late + SETTLE < r)
        hi = sum(1 for ev in self.events if ev.kind == name and ev.early <= r)
        return lo, hi

    def irq_value(self, c):
        if c - self.irq_en_cycle <= IRQ_LAG:
            return None
        status, mask = self.status_value(c - IRQ_LAG)
        status2, mask2 = self.status_value(c)
        en = self.irq_en
        if (status & mask & en) and (status2 & mask2 & en):
            return 1
        if (mask & en) == en and (mask2 & en) == en and not (status & en) and not (status2 & en):
            return 0
        return None

    def access(self, a, c):
        p = self.p
        addr, data = a.addr, a.data & 0xFFFFFFFF
        err = 0
        kind, exp_a, exp_b = "eq", 0, 0xFFFFFFFF
        aligned = addr & 3 == 0
        pat_end = ADDR_PATTERN + 4 * p.pat_words
        counter_end = ADDR_COUNTERS + 4 * len(COUNTERS)
        mapped = aligned and (addr in (ADDR_ID, ADDR_PARAMS, ADDR_THR, ADDR_LEVEL, ADDR_SMOOTH,
                                       ADDR_PAT_COMMIT, ADDR_TIME, ADDR_STATUS, ADDR_IRQ_EN)
                              or ADDR_COUNTERS <= addr < counter_end or ADDR_PATTERN <= addr < pat_end)
        if a.write:
            exp_b = 0
            if not mapped or a.strb != 0xF:
                err = 1
            elif addr in (ADDR_ID, ADDR_PARAMS, ADDR_TIME) or ADDR_COUNTERS <= addr < counter_end:
                err = 1
            elif addr == ADDR_THR:
                err = int(data >> 16 != 0)
                if not err:
                    self.thr = data
            elif addr == ADDR_LEVEL:
                err = int(data >> 9 != 0 or data == 0)
                if not err:
                    self.level = data
            elif addr == ADDR_SMOOTH:
                err = int(data > p.h_max or data < p.h_min)
                if not err:
                    self.half = data
            elif addr == ADDR_PAT_COMMIT:
                err = int(data >> 1 != 0)
                if not err and data & 1:
                    self.pattern = list(self.pattern_buf)
            elif addr == ADDR_STATUS:
                err = int(data >> p.status_w != 0)
                if not err:
                    for bit, name in enumerate(STATUS_EVENTS):
                        if data >> bit & 1:
                            self.clears[name].append(c)
            elif addr == ADDR_IRQ_EN:
                err = int(data >> p.status_w != 0)
                if not err:
                    self.irq_en = data
                    self.irq_en_cycle = c
            else:
                self.pattern_buf[(addr - ADDR_PATTERN) // 4] = data
            if err == 0 and addr == ADDR_STATUS:
                self.irq_en_cycle = c
        else:
            value = 0
            if not mapped:
                err = 1
            elif addr == ADDR_ID:
                value = p.id_value
            elif addr == ADDR_PARAMS:
                value = p.params_value()
            elif addr == ADDR_THR:
                value = self.thr
            elif addr == ADDR_LEVEL:
                value = self.level
            elif addr == ADDR_SMOOTH:
                value = self.half
            elif addr == ADDR_TIME:
                value = (p.lanes * (c - self.r0)) & 0xFFFFFFFF
            elif addr == ADDR_STATUS:
                value, exp_b = self.status_value(c)
            elif addr == ADDR_IRQ_EN:
                value = self.irq_en
            elif ADDR_COUNTERS <= addr < counter_end:
                lo, hi = self.counter_range(COUNTERS[(addr - ADDR_COUNTERS) // 4], c)
                kind, value, exp_b = "range", lo, hi
            elif ADDR_PATTERN <= addr < pat_end:
                value = self.pattern_buf[(addr - ADDR_PATTERN) // 4]
            exp_a = value
        self.exp.apb.append(dict(access=a, cycle=c, err=err, kind=kind, a=exp_a, b=exp_b))


def pack_beat(p, y):
    """output beat (4, LANES) of XI, XQ, YI, YQ as beat_t"""
    value = 0
    mask = (1 << p.sym_w) - 1
    for pol in range(2):
        for lane in range(p.lanes):
            i = int(y[2 * pol, lane]) & mask
            q = int(y[2 * pol + 1, lane]) & mask
            value |= (i | (q << p.sym_w)) << (2 * p.sym_w * (pol * p.lanes + lane))
    return value


def pack_input(p, beat):
    """input beat (4, SPB) as tr_beat_t"""
    mask = (1 << p.sym_w) - 1
    b = np.asarray(beat, dtype=np.int64) & mask
    words = b[0::2] | (b[1::2] << p.sym_w)
    value = 0
    for pol in (1, 0):
        for s in range(p.spb - 1, -1, -1):
            value = (value << (2 * p.sym_w)) | int(words[pol, s])
    return value


def hexw(value, bits):
    return format(value & ((1 << bits) - 1), "0%dx" % ((bits + 3) // 4))


def write_vectors(stim, out_dir):
    """runs the model and writes the testbench's vector files; returns the model"""
    p = stim.p
    model = Model(stim)
    exp = model.run()
    out = Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.txt", "w") as f:
        for c in range(stim.cycles):
            data = pack_input(p, stim.beat(c)) if stim.valid[c] else 0
            f.write(f"{stim.rst_n[c]} {stim.valid[c]} {exp.g_valid[c]} {hexw(exp.g_data[c], p.grant_w)} "
                    f"{hexw(data, p.tr_beat_w)}\n")
    with open(out / "exp_ctl.txt", "w") as f:
        for c in range(stim.cycles):
            t = "x" if exp.tready[c] is None else str(exp.tready[c])
            i = "x" if exp.irq[c] is None else str(exp.irq[c])
            f.write(f"{int(exp.check[c])} {t} {i}\n")
    with open(out / "exp_out.txt", "w") as f:
        for cyc in sorted(exp.out):
            tuser, last, data, _ = exp.out[cyc]
            f.write(f"{cyc} {last} {hexw(tuser, p.tuser_in_w)} {hexw(data, p.beat_w)}\n")
    with open(out / "exp_rec.txt", "w") as f:
        recs = [(cyc, 0, v) for cyc, v in exp.srec.items()] + [(cyc, 1, v) for cyc, v in exp.erec.items()]
        for cyc, kind, v in sorted(recs):
            f.write(f"{cyc} {kind} {hexw(v, p.srec_w if kind == 0 else p.erec_w)}\n")
    with open(out / "apb.txt", "w") as f:
        for e in exp.apb:
            a = e["access"]
            f.write(f"{a.cycle} {int(a.write)} {a.addr:03x} {a.data & 0xFFFFFFFF:08x} {a.strb:x} {e['err']} "
                    f"{0 if e['kind'] == 'eq' else 1} {e['a']:08x} {e['b']:08x}\n")
    with open(out / "cycles.txt", "w") as f:
        f.write(f"{stim.cycles}\n")
    with open(out / "summary.txt", "w") as f:
        for b in model.bursts:
            g = b["grant"]
            state = "dropped by reset" if b.get("dropped") else "leaves"
            f.write(f"seq {b['seq']} src {g.src} T0 {g.start} W {g.half} L {g.length} found {int(b['found'])} "
                    f"m0 {b['m0']} phase {b['phi'][0]} gain {b['gain']} drift {b['drift']} "
                    f"limit {int(b['limit'])} {state} cycles {b['out_cycles'][0]}..{b['out_cycles'][-1]}\n")
        for r in model.refused:
            f.write(f"refused {r['reason']} at cycle {r['cycle']} T0 {r['grant'].start}\n")
    return model
