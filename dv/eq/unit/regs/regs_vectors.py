#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, "dv/eq/unit/regs")
import regmodel as rm  # noqa: E402
from regmodel import EqParams, RegModel, event_mask  # noqa: E402

TESTS = ("reset", "config", "errors", "status", "train", "table", "pipe")


class Sequence:
    def __init__(self, p, rng):
        self.p = p
        self.rng = rng
        self.model = RegModel(p)
        self.lines = []

    def hexv(self, value):
        return "x" if value is None else format(value, "x")

    def read(self, addr):
        data, err = self.model.read(addr)
        self.lines.append(f"R {addr:x} {self.hexv(data)} {err}")

    def write(self, addr, data, strb=0xF):
        err = self.model.write(addr, data, strb)
        self.lines.append(f"W {addr:x} {data:x} {strb:x} {err}")
        return err

    def write_read(self, addr, data, strb=0xF):
        self.write(addr, data, strb)
        self.read(addr)

    def write_event(self, addr, data, events):
        # the events pulse in the access cycle of the write
        clear = data & 0x7F if addr == rm.STATUS else 0
        if addr == rm.STATUS:
            err = 0
            self.model.event(events, clear)
        else:
            err = self.model.write(addr, data)
            self.model.event(events)
        self.lines.append(f"X {addr:x} {data:x} {events:x} {err}")

    def event(self, events):
        self.model.event(events)
        self.lines.append(f"E {events:x}")

    def check(self):
        cfg, _ = self.model.cfg()
        self.lines.append(f"C {cfg:x} {self.model.irq()}")

    def check_bank(self, bank):
        self.lines.append(f"B {bank} {self.model.bank_value(bank):x}")

    def piped(self, addr, data, bank=0):
        old_cfg, _ = self.model.cfg()
        old_bank = self.model.bank_value(bank)
        assert self.model.write(addr, data) == 0
        new_cfg, _ = self.model.cfg()
        new_bank = self.model.bank_value(bank)
        self.lines.append(f"P {addr:x} {data:x} {old_cfg:x} {new_cfg:x} {bank} {old_bank:x} "
                          f"{new_bank:x}")

    def command(self, data, delay, rsp_valid=0, rsp_set=0):
        if (data >> 8) & 3 == 0 or data & ~0x3FF:
            err = self.model.write(rm.TBL_CMD, data)
            self.lines.append(f"T {data:x} {err} 0 0 0 0")
            return
        _, _, req_set = self.model.command(data, rsp_valid, rsp_set)
        self.lines.append(f"T {data:x} 0 {delay} {rsp_valid} {rsp_set:x} {req_set:x}")

    def reset(self, cycles):
        self.model.reset()
        self.lines.append(f"Z {cycles}")

    def idle(self, cycles):
        self.lines.append(f"I {cycles}")

    # helpers

    def rand32(self):
        return self.rng.getrandbits(32)

    def fill_banks(self):
        for bank in range(2):
            for word in range(self.model.train_words):
                self.write(rm.TRAIN_MEM + 0x200 * bank + 4 * word, self.rand32())

    def fill_window(self):
        for word in range(self.p.tap_words):
            self.write(rm.TAP_WIN + 4 * word, self.rand32())

    def rand_set(self):
        return self.rng.getrandbits(32 * self.p.tap_words)

    def config_regs(self):
        return (rm.TRAIN, rm.AMP, rm.LAMBDA, rm.THR, rm.BANK, rm.IRQ_EN, rm.TBL_CMD)

    def read_all(self):
        for addr in (rm.ID, rm.PARAMS, rm.TRAIN, rm.AMP, rm.LAMBDA, rm.THR, rm.BANK, rm.STATUS,
                     rm.IRQ_EN, rm.TBL_CMD, rm.TBL_STATUS):
            self.read(addr)
        for index in range(len(rm.COUNTER_NAMES)):
            self.read(rm.COUNTER_BASE + 4 * index)


def unmapped(p):
    train_words = p.t_max // 8
    addrs = [0x01C, 0x028, 0x07C, 0x088, 0x0FC, 0x120, 0x200, 0x3FC,
             rm.TAP_WIN + 4 * p.tap_words, 0x7FC, 0xC00, 0xE00, 0xFFC,
             rm.TRAIN_MEM + 0x1FC, rm.TRAIN_MEM + 0x3FC]
    if train_words < 0x80:
        addrs += [rm.TRAIN_MEM + 4 * train_words, rm.TRAIN_MEM + 0x200 + 4 * train_words]
    return addrs


def test_reset(seq):
    seq.check()
    seq.read_all()
    seq.fill_banks()
    seq.fill_window()
    seq.write(rm.TRAIN, 64 | (1 << 16))
    seq.write(rm.AMP, 7)
    seq.write(rm.LAMBDA, 0x12345)
    seq.write(rm.THR, 0x1234)
    seq.write(rm.BANK, 1)
    seq.write(rm.IRQ_EN, 0x7F)
    seq.event(event_mask(*rm.EVENTS))
    seq.command(0x105, 2, 1, seq.rand_set())
    seq.idle(2)
    seq.check()
    seq.read_all()
    seq.reset(3)
    seq.check()
    seq.read_all()
    for bank in range(2):
        seq.check_bank(bank)
    for word in range(seq.p.tap_words):
        seq.read(rm.TAP_WIN + 4 * word)


def test_config(seq):
    p, rng = seq.p, seq.rng
    t_values = list(range(64, p.t_max + 1, 64))
    for _ in range(3):
        for t in (64, p.t_max, rng.choice(t_values)):
            for m in (1, p.m_max, rng.randint(1, p.m_max)):
                seq.write_read(rm.TRAIN, t | (m << 16))
                seq.check()
    for t, m in ((0, 1), (32, 1), (p.t_max + 64, 1), (100, 1), (0xFFC0, 1), (64, 0),
                 (64, p.m_max + 1), (64, 31)):
        seq.write_read(rm.TRAIN, t | (m << 16))
    for amp in (1, 255, rng.randint(2, 254), 0, 0x100):
        seq.write_read(rm.AMP, amp)
    for _ in range(4):
        seq.write_read(rm.LAMBDA, rng.getrandbits(20))
        seq.write_read(rm.THR, rng.getrandbits(16))
        seq.write_read(rm.BANK, rng.getrandbits(1))
        seq.write_read(rm.IRQ_EN, rng.getrandbits(7))
        seq.check()
    # reserved bits
    for addr, used in rm.RESERVED_FREE.items():
        offset = getattr(rm, addr)
        for bit in [b for b in range(32) if not used >> b & 1][::5] + [31]:
            if offset == rm.TBL_CMD:
                seq.command(0x100 | (1 << bit), 0)
            else:
                seq.write_read(offset, (rng.getrandbits(32) & used) | (1 << bit))
        seq.check()
    for value in (0, 0xFFFFF, 0x8000):
        seq.write_read(rm.LAMBDA, value)
        seq.write_read(rm.THR, value)
    seq.write_read(rm.BANK, 0)
    seq.write_read(rm.BANK, 1)
    seq.check()


def test_errors(seq):
    p, rng = seq.p, seq.rng
    for addr in unmapped(p):
        seq.read(addr)
        seq.write(addr, seq.rand32())
    # unaligned addresses of mapped words
    for addr in (rm.ID, rm.TRAIN, rm.AMP, rm.STATUS, rm.IRQ_EN, rm.TBL_CMD, rm.COUNTER_BASE,
                 rm.TAP_WIN, rm.TRAIN_MEM, rm.TRAIN_MEM + 0x200):
        for low in (1, 2, 3):
            seq.read(addr + low)
            seq.write(addr + low, 0x40 | (1 << 16))
        seq.read(addr)
    for addr in (rm.ID, rm.PARAMS, rm.TBL_STATUS):
        seq.write_read(addr, seq.rand32())
    for index in range(len(rm.COUNTER_NAMES)):
        seq.write_read(rm.COUNTER_BASE + 4 * index, seq.rand32())
    seq.fill_window()
    seq.fill_banks()
    good = {rm.TRAIN: 128 | (3 << 16), rm.AMP: 9, rm.LAMBDA: 77, rm.THR: 99, rm.BANK: 1,
            rm.IRQ_EN: 0x55, rm.STATUS: 0x7F, rm.TAP_WIN + 4: 0x1234,
            rm.TRAIN_MEM + 8: 0xABCD, rm.TRAIN_MEM + 0x200: 0x5678}
    for addr, value in good.items():
        for strb in (0x0, 0x1, 0x7, 0xE, rng.randint(1, 14)):
            seq.write_read(addr, value, strb)
    seq.command(0x0FF, 0)
    seq.command(0x000, 0)
    seq.read(rm.TBL_CMD)
    seq.check()
    for bank in range(2):
        seq.check_bank(bank)


def test_status(seq):
    rng = seq.rng
    seq.read_all()
    for name in rm.EVENTS:
        for _ in range(rng.randint(1, 3)):
            seq.event(event_mask(name))
        seq.read_all()
    for _ in range(40):
        seq.event(rng.getrandbits(len(rm.EVENTS)))
    seq.read_all()
    seq.check()
    # enables one at a time
    for bit in range(7):
        seq.write(rm.IRQ_EN, 1 << bit)
        seq.check()
        seq.write(rm.STATUS, 0x7F)
        seq.check()
        seq.event(event_mask(rm.STATUS_EVENT[bit]))
        seq.check()
        seq.write(rm.STATUS, 0x7F & ~(1 << bit))
        seq.check()
        seq.write(rm.STATUS, 1 << bit)
        seq.check()
        seq.read(rm.STATUS)
    seq.write(rm.IRQ_EN, 0x7F)
    for _ in range(20):
        seq.event(rng.getrandbits(len(rm.EVENTS)))
        seq.check()
        seq.write(rm.STATUS, rng.getrandbits(7))
        seq.check()
        seq.read(rm.STATUS)
    # an event in the cycle of a clear stays set
    for bit in range(7):
        seq.event(event_mask(rm.STATUS_EVENT[bit]))
        seq.write_event(rm.STATUS, 1 << bit, event_mask(rm.STATUS_EVENT[bit]))
        seq.read(rm.STATUS)
        seq.check()
        seq.write_event(rm.STATUS, 0x7F, event_mask(rm.STATUS_EVENT[(bit + 1) % 7]))
        seq.read(rm.STATUS)
        seq.check()
    for _ in range(10):
        seq.write_event(rm.STATUS, rng.getrandbits(7), rng.getrandbits(len(rm.EVENTS)))
        seq.read(rm.STATUS)
        seq.write_event(rm.IRQ_EN, rng.getrandbits(7), rng.getrandbits(len(rm.EVENTS)))
        seq.check()
    seq.read_all()


def test_train(seq):
    p, rng = seq.p, seq.rng
    seq.fill_banks()
    for bank in range(2):
        seq.check_bank(bank)
    for _ in range(3 * seq.model.train_words):
        bank = rng.randint(0, 1)
        word = rng.randrange(seq.model.train_words)
        seq.write_read(rm.TRAIN_MEM + 0x200 * bank + 4 * word, seq.rand32())
    for bank in range(2):
        for word in range(seq.model.train_words):
            seq.read(rm.TRAIN_MEM + 0x200 * bank + 4 * word)
        seq.check_bank(bank)
    for word in range(p.tap_words):
        seq.write_read(rm.TAP_WIN + 4 * word, seq.rand32())
    for addr in unmapped(p):
        seq.write(addr, seq.rand32())
    for bank in range(2):
        seq.check_bank(bank)


def test_table(seq):
    rng = seq.rng
    seq.fill_window()
    for delay in range(8):
        for op in (1, 2, 3):
            src = rng.randrange(256)
            seq.command((op << 8) | src, delay, rng.randint(0, 1), seq.rand_set())
            seq.read(rm.TBL_CMD)
            seq.read(rm.TBL_STATUS)
            for word in rng.sample(range(seq.p.tap_words), 3):
                seq.read(rm.TAP_WIN + 4 * word)
    for _ in range(30):
        op = rng.choice((1, 1, 2, 3, 0))
        seq.command((op << 8) | rng.randrange(256) | (rng.getrandbits(1) << 12),
                    rng.randint(0, 12), rng.randint(0, 1), seq.rand_set())
        if rng.random() < 0.3:
            word = rng.randrange(seq.p.tap_words)
            seq.write(rm.TAP_WIN + 4 * word, seq.rand32())
        seq.read(rm.TBL_CMD)
        seq.read(rm.TBL_STATUS)
    for word in range(seq.p.tap_words):
        seq.read(rm.TAP_WIN + 4 * word)


def test_pipe(seq):
    p, rng = seq.p, seq.rng
    seq.fill_banks()
    t_values = list(range(64, p.t_max + 1, 64))
    for _ in range(10):
        seq.piped(rm.TRAIN, rng.choice(t_values) | (rng.randint(1, p.m_max) << 16))
        seq.piped(rm.AMP, rng.randint(1, 255))
        seq.piped(rm.LAMBDA, rng.getrandbits(20))
        seq.piped(rm.THR, rng.getrandbits(16))
        seq.piped(rm.BANK, rng.getrandbits(1))
        bank = rng.randint(0, 1)
        seq.piped(rm.TRAIN_MEM + 0x200 * bank + 4 * rng.randrange(seq.model.train_words),
                  seq.rand32(), bank)
        seq.read(rm.TRAIN)
        seq.check()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("--test", choices=TESTS + ("all",), default="all")
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--t-max", type=int, default=512)
    parser.add_argument("--m-max", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    p = EqParams(lanes=args.lanes, ntaps=args.ntaps, t_max=args.t_max, m_max=args.m_max)
    seq = Sequence(p, random.Random(args.seed))
    for test in (TESTS if args.test == "all" else (args.test,)):
        globals()["test_" + test](seq)
    path = Path(args.build) / "regs_ops.txt"
    path.write_text(f"lanes {p.lanes} ntaps {p.ntaps} ops {len(seq.lines)}\n" +
                    "\n".join(seq.lines) + "\n")
    print(f"regs vectors: {args.test}, {len(seq.lines)} operations")


if __name__ == "__main__":
    main()
