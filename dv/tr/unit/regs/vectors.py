"""Stimulus and expected outputs of the bcr_tr_regs testbench, cycle by cycle.

The model follows the Bursa-TR interface specification (Registers, Reset):
the register map, the PSLVERR rules, W1C with an event in the same cycle, the
counters and the pattern commit. A counter or STATUS read within 8 cycles of an
event that changes it may return the value before or after the event, so such
reads are checked against both. Settings writes reach the outputs in the
second cycle after their access phase, as the microarchitecture gives.
"""

import argparse
import sys

import numpy as np

TS_MOD = 1 << 32
READ_SLACK = 8
EVENTS = ("grant", "range", "late", "order", "overlap", "found", "not_found", "limit", "gap")
STATUS_EVENTS = ("range", "late", "order", "overlap", "not_found", "limit", "gap")
COUNTERS = EVENTS
ID_VALUE = 0x4254_0001
THR_RESET = 0x1E00
LEVEL_RESET = 128
H_RESET = 8

A_ID = 0x000
A_PARAMS = 0x004
A_THR = 0x008
A_LEVEL = 0x00C
A_SMOOTH = 0x010
A_COMMIT = 0x014
A_TIME = 0x018
A_STATUS = 0x020
A_IRQ_EN = 0x024
A_COUNTER = 0x100
A_PATTERN = 0x400


def status_of(events):
    return sum(1 << i for i, name in enumerate(STATUS_EVENTS) if events >> EVENTS.index(name) & 1)


class Params:
    def __init__(self, lanes, w_max, d):
        self.lanes = lanes
        self.w_max = w_max
        self.d = d
        self.pat_words = d // 8


class Model:
    def __init__(self, p):
        self.p = p
        self.reset()
        self.history = []

    def reset(self):
        self.thr = THR_RESET
        self.level = LEVEL_RESET
        self.half = H_RESET
        self.buffer = [0] * self.p.pat_words
        self.pattern = [0] * self.p.pat_words
        self.status = 0
        self.irq_en = 0
        self.counters = [0] * len(COUNTERS)
        self.pending = None
        self.events_seen = []

    def decode(self, write, addr, data, strb):
        """(mapped, error) of an access by the specification's rules."""
        p = self.p
        if addr & 3:
            return False, True
        ro = addr in (A_ID, A_PARAMS, A_TIME) or A_COUNTER <= addr < A_COUNTER + 4 * len(COUNTERS)
        rw = addr in (A_THR, A_LEVEL, A_SMOOTH, A_COMMIT, A_STATUS, A_IRQ_EN) or (
            A_PATTERN <= addr < A_PATTERN + 4 * p.pat_words)
        if not (ro or rw):
            return False, True
        if not write:
            return True, False
        if strb != 0xF or ro:
            return True, True
        if addr == A_THR:
            return True, data >> 16 != 0
        if addr == A_LEVEL:
            return True, data >> 9 != 0 or data == 0
        if addr == A_SMOOTH:
            return True, not 1 <= data <= 8
        if addr == A_COMMIT:
            return True, data >> 1 != 0
        if addr in (A_STATUS, A_IRQ_EN):
            return True, data >> 7 != 0
        return True, False

    def read_value(self, addr, now):
        p = self.p
        if addr == A_ID:
            return ID_VALUE
        if addr == A_PARAMS:
            return p.lanes | (p.w_max << 8) | (p.d << 16)
        if addr == A_THR:
            return self.thr
        if addr == A_LEVEL:
            return self.level
        if addr == A_SMOOTH:
            return self.half
        if addr == A_TIME:
            return now
        if addr == A_STATUS:
            return self.status
        if addr == A_IRQ_EN:
            return self.irq_en
        if A_PATTERN <= addr < A_PATTERN + 4 * p.pat_words:
            return self.buffer[(addr - A_PATTERN) // 4]
        return 0

    def step(self, rst_n, psel, penable, pwrite, addr, data, strb, now, events):
        out = {"chk": 1, "pready": 0, "pslverr": 0, "rkind": 0, "rlo": 0, "rhi": 0,
               "rmask": 0xFFFFFFFF, "thr": self.thr, "level": self.level, "half": self.half,
               "pattern": self.pattern, "irqchk": 0, "irq": 0}
        recent = self.events_seen[-READ_SLACK:] + [events]
        recent_any = 0
        for value in recent:
            recent_any |= value
        if rst_n:
            out["irqchk"] = int(status_of(recent_any) == 0)
            out["irq"] = int((self.status & self.irq_en) != 0)

        access = rst_n and psel and penable
        clear = 0
        write_setting = None
        if access:
            mapped, error = self.decode(pwrite, addr, data, strb)
            out["pready"] = 1
            out["pslverr"] = int(error)
            if not pwrite:
                out["rkind"] = 1
                out["rlo"] = self.read_value(addr, now) if mapped else 0
                index = (addr - A_COUNTER) // 4
                if mapped and A_COUNTER <= addr < A_COUNTER + 4 * len(COUNTERS):
                    out["rkind"] = 2
                    out["rlo"] = self.counters[index] - sum(
                        value >> index & 1 for value in self.events_seen[-READ_SLACK:])
                    out["rhi"] = self.counters[index] + (events >> index & 1)
                elif mapped and addr == A_STATUS:
                    out["rmask"] = 0xFFFFFFFF & ~status_of(recent_any)
            elif not error:
                if addr == A_STATUS:
                    clear = data
                elif addr == A_IRQ_EN:
                    write_setting = ("irq_en", data)
                else:
                    write_setting = ("setting", addr, data)

        # next state
        if not rst_n:
            self.reset()
            return out
        if self.pending is not None:
            _, paddr, pdata = self.pending
            if paddr == A_THR:
                self.thr = pdata
            elif paddr == A_LEVEL:
                self.level = pdata
            elif paddr == A_SMOOTH:
                self.half = pdata
            elif paddr == A_COMMIT:
                if pdata & 1:
                    self.pattern = list(self.buffer)
            else:
                self.buffer[(paddr - A_PATTERN) // 4] = pdata
        self.pending = None
        if write_setting is not None:
            if write_setting[0] == "irq_en":
                self.irq_en = write_setting[1]
            else:
                self.pending = write_setting
        self.status = (self.status & ~clear) | status_of(events)
        for index in range(len(COUNTERS)):
            self.counters[index] = (self.counters[index] + (events >> index & 1)) % TS_MOD
        self.events_seen.append(events)
        self.events_seen = self.events_seen[-READ_SLACK:]
        return out


class Run:
    def __init__(self, p, rng):
        self.p = p
        self.rng = rng
        self.model = Model(p)
        self.lines = []
        self.event_rate = 0.0
        self.counts = {"reads": 0, "writes": 0, "errors": 0}

    def cycle(self, rst_n=1, psel=0, penable=0, pwrite=0, addr=None, data=None, strb=None,
              events=None):
        rng = self.rng
        if addr is None:
            addr = int(rng.integers(0, 1 << 12))
            data = int(rng.integers(0, 1 << 32))
            strb = int(rng.integers(0, 16))
            pwrite = int(rng.integers(0, 2)) if not psel else pwrite
        if events is None:
            events = 0
            if rng.random() < self.event_rate:
                events = int(rng.integers(0, 1 << len(EVENTS)))
        now = int(rng.integers(0, TS_MOD))
        prot = int(rng.integers(0, 8))
        out = self.model.step(rst_n, psel, penable, pwrite, addr, data, strb, now, events)
        self.lines.append((rst_n, psel, penable, pwrite, addr, data, strb, prot, now, events, out))
        return out

    def idle(self, count, rst_n=1):
        for _ in range(count):
            self.cycle(rst_n=rst_n)

    def access(self, write, addr, data=0, strb=0xF, events=None, gap=None, expect_error=None):
        """Setup and access phase, held while in reset, then the given idle cycles."""
        rng = self.rng
        data = data % TS_MOD
        strb = strb if write else 0
        self.cycle(psel=1, pwrite=write, addr=addr, data=data, strb=strb)
        for _ in range(100):
            out = self.cycle(psel=1, penable=1, pwrite=write, addr=addr, data=data, strb=strb,
                             events=events)
            if out["pready"]:
                break
        self.counts["writes" if write else "reads"] += 1
        self.counts["errors"] += out["pslverr"]
        if expect_error is not None and out["pslverr"] != int(expect_error):
            sys.exit(f"scenario: access {write} {addr:03x} {data:08x} {strb:x} gave "
                     f"pslverr {out['pslverr']}, expected {int(expect_error)}")
        self.idle(int(rng.integers(0, 3)) if gap is None else gap)
        return out

    def read(self, addr, **kwargs):
        return self.access(0, addr, **kwargs)

    def write(self, addr, data, **kwargs):
        return self.access(1, addr, data, **kwargs)

    def save(self, path):
        p = self.p
        with open(path, "w") as handle:
            handle.write(f"{p.lanes} {p.w_max} {p.d} {len(self.lines)}\n")
            for rst_n, psel, penable, pwrite, addr, data, strb, prot, now, events, o in self.lines:
                pattern = 0
                for index, word in enumerate(o["pattern"]):
                    pattern |= word << (32 * index)
                handle.write(
                    f"{rst_n} {psel} {penable} {pwrite} {addr:03x} {data:08x} {strb:x} {prot:x} "
                    f"{now:08x} {events:03x} {o['chk']} {o['pready']} {o['pslverr']} "
                    f"{o['rkind']} {o['rlo'] % TS_MOD:08x} {o['rhi'] % TS_MOD:08x} "
                    f"{o['rmask']:08x} {o['thr']:x} {o['level']:x} {o['half']:x} "
                    f"{o['irqchk']} {o['irq']} {pattern:x}\n")


def mapped_addresses(p):
    plain = [A_ID, A_PARAMS, A_THR, A_LEVEL, A_SMOOTH, A_COMMIT, A_TIME, A_STATUS, A_IRQ_EN]
    return (plain + [A_COUNTER + 4 * i for i in range(len(COUNTERS))]
            + [A_PATTERN + 4 * w for w in range(p.pat_words)])


def scenario_registers(run):
    p = run.p
    rng = run.rng
    run.idle(2, rst_n=0)

    # every register at its reset value, the first read in the first cycle after reset
    run.cycle(rst_n=0, psel=1, pwrite=0, addr=A_THR, data=0, strb=0)
    out = run.cycle(psel=1, penable=1, pwrite=0, addr=A_THR, data=0, strb=0)
    if not out["pready"]:
        sys.exit("scenario: no pready in the first cycle after reset")
    for addr in mapped_addresses(p):
        run.read(addr, expect_error=False)

    # read-write registers, their limits and random legal values
    for addr, values in ((A_THR, [0, 0xFFFF, 1, int(rng.integers(0, 1 << 16))]),
                         (A_LEVEL, [1, 511, 256, int(rng.integers(1, 512))]),
                         (A_SMOOTH, [1, 8, 4, int(rng.integers(1, 9))]),
                         (A_IRQ_EN, [0x7F, 0, 0x55, int(rng.integers(0, 128))])):
        for value in values:
            run.write(addr, value, expect_error=False, gap=int(rng.integers(0, 2)))
            run.read(addr)

    # writes back to back, each seen by the outputs two cycles after its access
    for value in (0x1234, 0x4321, 0xFFFF):
        run.write(A_THR, value, gap=0)
    run.write(A_LEVEL, 77, gap=0)
    run.write(A_SMOOTH, 3, gap=0)
    run.idle(2)

    # pattern buffer, commit, and the active pattern held until the next commit
    words = [int(v) for v in rng.integers(0, 1 << 32, p.pat_words)]
    for w, word in enumerate(words):
        run.write(A_PATTERN + 4 * w, word, expect_error=False)
    for w in range(p.pat_words):
        run.read(A_PATTERN + 4 * w)
    run.write(A_COMMIT, 0, expect_error=False)
    run.idle(3)
    run.write(A_COMMIT, 1, expect_error=False)
    run.read(A_COMMIT, expect_error=False)
    run.write(A_PATTERN, 0xFFFFFFFF, gap=0)
    run.write(A_COMMIT, 1, gap=0)
    run.write(A_PATTERN + 4 * (p.pat_words - 1), 0x0F0F0F0F, gap=0)
    run.idle(4)
    run.write(A_COMMIT, 1, gap=5)

    # time reads the timestamp of its own cycle
    for _ in range(6):
        run.read(A_TIME, gap=int(rng.integers(0, 3)))
    run.idle(4)


def scenario_errors(run):
    p = run.p
    run.idle(2, rst_n=0)
    run.idle(1)
    top = A_PATTERN + 4 * p.pat_words
    unmapped = [0x01C, 0x028, 0x02C, 0x040, 0x0FC, 0x124, 0x128, 0x200, 0x3FC, top, 0xFFC]
    if p.pat_words < 16:
        unmapped.append(A_PATTERN + 4 * 15)
    unaligned = [0x001, 0x00A, 0x00F, 0x022, 0x101, 0x123, 0x401, 0x402]

    # reads of unmapped and unaligned addresses return zero with an error
    for addr in unmapped + unaligned:
        run.read(addr, expect_error=True)

    # writes that change nothing: strobes, read-only, unmapped, unaligned
    for addr in mapped_addresses(p):
        for strb in (0x0, 0x7, 0xE, 0x1):
            run.write(addr, 0x5, strb=strb, expect_error=True, gap=0)
    for addr in (A_ID, A_PARAMS, A_TIME, A_COUNTER, A_COUNTER + 32):
        run.write(addr, 1, expect_error=True)
    for addr in unmapped + unaligned:
        run.write(addr, 0x3, expect_error=True, gap=0)

    # illegal values and reserved bits
    for addr, value in ((A_LEVEL, 0), (A_LEVEL, 512), (A_LEVEL, 0x80000080), (A_SMOOTH, 0),
                        (A_SMOOTH, 9), (A_SMOOTH, 15), (A_SMOOTH, 0x18), (A_THR, 0x10000),
                        (A_THR, 0x80000000), (A_COMMIT, 2), (A_COMMIT, 0x80000001),
                        (A_STATUS, 0x80), (A_STATUS, 0xFF), (A_IRQ_EN, 0x80),
                        (A_IRQ_EN, 0x100)):
        run.write(addr, value, expect_error=True, gap=0)
        run.read(addr)

    # legal edges beside them
    for addr, value in ((A_LEVEL, 511), (A_SMOOTH, 8), (A_THR, 0xFFFF), (A_IRQ_EN, 0x7F),
                        (A_STATUS, 0x7F)):
        run.write(addr, value, expect_error=False)
    for addr in mapped_addresses(p):
        run.read(addr)
    run.idle(3)


def scenario_status(run):
    p = run.p
    rng = run.rng
    run.idle(2, rst_n=0)
    run.idle(1)
    run.write(A_IRQ_EN, 0x7F)
    full = (1 << len(EVENTS)) - 1

    # each event alone, counted and sticky, the interrupt with every enable
    for index in range(len(EVENTS)):
        run.idle(2)
        for _ in range(index + 1):
            run.cycle(events=1 << index)
        run.idle(READ_SLACK + 1)
        run.read(A_STATUS)
        run.read(A_COUNTER + 4 * index)
        run.write(A_STATUS, 0x7F)
        run.idle(2)

    # a W1C whose access cycle carries an event on the same bit keeps it set
    for index, name in enumerate(STATUS_EVENTS):
        bit = 1 << EVENTS.index(name)
        run.cycle(events=bit)
        run.idle(READ_SLACK + 1)
        run.write(A_STATUS, 1 << index, events=bit)
        run.idle(READ_SLACK + 1)
        run.read(A_STATUS)
        run.write(A_STATUS, 1 << index, events=0)
        run.idle(READ_SLACK + 1)
        run.read(A_STATUS)

    # an event a cycle before or after the W1C is cleared or set as its cycle says
    run.cycle(events=full)
    run.idle(READ_SLACK + 1)
    run.cycle(psel=1, pwrite=1, addr=A_STATUS, data=0x7F, strb=0xF, events=full)
    run.cycle(psel=1, penable=1, pwrite=1, addr=A_STATUS, data=0x7F, strb=0xF, events=0)
    run.cycle(events=1 << EVENTS.index("gap"))
    run.idle(READ_SLACK + 1)
    run.read(A_STATUS)

    # enables one at a time
    run.write(A_STATUS, 0x7F)
    run.cycle(events=full)
    for index in range(len(STATUS_EVENTS)):
        run.write(A_IRQ_EN, 1 << index)
        run.idle(2)
        run.write(A_STATUS, 1 << index)
        run.idle(2)
        run.write(A_STATUS, 0)
    run.write(A_IRQ_EN, 0)
    run.cycle(events=full)
    run.idle(3)

    # busy traffic with reads inside and outside the slack
    run.event_rate = 0.5
    for _ in range(60):
        addr = A_COUNTER + 4 * int(rng.integers(0, len(COUNTERS)))
        choice = rng.random()
        if choice < 0.4:
            run.read(addr)
        elif choice < 0.6:
            run.read(A_STATUS)
        elif choice < 0.8:
            run.write(A_STATUS, int(rng.integers(0, 128)))
        else:
            run.write(A_IRQ_EN, int(rng.integers(0, 128)))
    run.event_rate = 0.0
    run.idle(READ_SLACK + 1)
    for index in range(len(COUNTERS)):
        run.read(A_COUNTER + 4 * index)
    run.read(A_STATUS)


def random_access(run):
    p = run.p
    rng = run.rng
    addrs = mapped_addresses(p)
    choice = rng.random()
    if choice < 0.45:
        run.read(int(rng.choice(addrs)))
    elif choice < 0.85:
        addr = int(rng.choice(addrs))
        legal = {A_THR: (0, 1 << 16), A_LEVEL: (1, 512), A_SMOOTH: (1, 9), A_COMMIT: (0, 2),
                 A_STATUS: (0, 128), A_IRQ_EN: (0, 128)}.get(addr, (0, 1 << 32))
        value = int(rng.integers(*legal)) if rng.random() < 0.85 else int(rng.integers(0, 1 << 32))
        run.write(addr, value, strb=0xF if rng.random() < 0.9 else int(rng.integers(0, 16)))
    else:
        run.access(int(rng.integers(0, 2)), int(rng.integers(0, 1 << 12)),
                   int(rng.integers(0, 1 << 32)), int(rng.integers(0, 16)))


def scenario_reset(run):
    p = run.p
    rng = run.rng
    run.idle(2, rst_n=0)
    run.idle(1)
    run.event_rate = 0.3
    for _ in range(40):
        random_access(run)
    for w in range(p.pat_words):
        run.write(A_PATTERN + 4 * w, int(rng.integers(0, 1 << 32)))
    run.write(A_COMMIT, 1)
    run.write(A_THR, 0x2222)
    run.write(A_IRQ_EN, 0x7F)

    # reset during a settings write's hold cycle, with events
    run.cycle(psel=1, pwrite=1, addr=A_LEVEL, data=5, strb=0xF)
    run.cycle(psel=1, penable=1, pwrite=1, addr=A_LEVEL, data=5, strb=0xF)
    run.idle(2, rst_n=0)

    # an access phase held across reset completes in the first cycle after it
    run.cycle(psel=1, pwrite=1, addr=A_SMOOTH, data=2, strb=0xF)
    run.cycle(rst_n=0, psel=1, penable=1, pwrite=1, addr=A_SMOOTH, data=2, strb=0xF)
    run.cycle(rst_n=0, psel=1, penable=1, pwrite=1, addr=A_SMOOTH, data=2, strb=0xF)
    run.cycle(psel=1, penable=1, pwrite=1, addr=A_SMOOTH, data=2, strb=0xF)
    run.event_rate = 0.0
    run.idle(READ_SLACK + 1)
    for addr in mapped_addresses(p):
        run.read(addr, gap=0)
    run.event_rate = 0.3
    for _ in range(40):
        random_access(run)
    run.idle(1, rst_n=0)
    run.read(A_LEVEL)
    run.event_rate = 0.0
    run.idle(READ_SLACK + 1)
    for index in range(len(COUNTERS)):
        run.read(A_COUNTER + 4 * index, gap=0)


def scenario_random(run, count, resets):
    rng = run.rng
    run.idle(3, rst_n=0)
    run.idle(1)
    run.event_rate = 0.2
    for index in range(count):
        random_access(run)
        if resets and index in set(range(count // (resets + 1), count, count // (resets + 1))):
            run.idle(int(rng.integers(1, 3)), rst_n=0)
    run.event_rate = 0.0
    run.idle(READ_SLACK + 1)
    for index in range(len(COUNTERS)):
        run.read(A_COUNTER + 4 * index, gap=0)
    run.read(A_STATUS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=("registers", "errors", "status", "reset", "random"))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--w-max", type=int, default=128)
    parser.add_argument("--d", type=int, default=128)
    parser.add_argument("--accesses", type=int, default=300)
    parser.add_argument("--resets", type=int, default=2)
    args = parser.parse_args()

    p = Params(args.lanes, args.w_max, args.d)
    run = Run(p, np.random.default_rng(args.seed))
    if args.scenario == "registers":
        scenario_registers(run)
    elif args.scenario == "errors":
        scenario_errors(run)
    elif args.scenario == "status":
        scenario_status(run)
    elif args.scenario == "reset":
        scenario_reset(run)
    else:
        scenario_random(run, args.accesses, args.resets)
    run.save(args.out)
    counts = " ".join(f"{k}={v}" for k, v in run.counts.items())
    print(f"{args.scenario}: {len(run.lines)} cycles, {counts}")


if __name__ == "__main__":
    main()
