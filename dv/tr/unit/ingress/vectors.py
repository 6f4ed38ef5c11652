"""Stimulus and expected outputs of the bcr_tr_ingress testbench, cycle by cycle.

The model follows the Bursa-TR interface specification (Time and the input
stream, Grants) and the hand-over cycles of the microarchitecture (Pipeline
and fixed delay). Beats are named by a 32-bit token that the testbench expands
into the beat's bits, so the file says which beat is expected where, and the
testbench builds its bits the same way for driving and for checking.
"""

import argparse
import sys

import numpy as np

TS_BITS = 32
TS_MOD = 1 << TS_BITS
GRANTS = 16
GRANT_LEAD = 2
SPAN_GAP = 3
SPAN_BEFORE = 2
SPAN_AFTER = 4
SEQ_MOD = 256
EVENTS = ("grant", "range", "late", "order", "overlap", "found", "not_found", "limit", "gap")


def signed(value, bits):
    value %= 1 << bits
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


class Params:
    def __init__(self, lanes, w_max, d):
        self.lanes = lanes
        self.w_max = w_max
        self.d = d
        self.shift = lanes.bit_length() - 1
        self.idx_bits = TS_BITS - self.shift
        self.idx_mod = 1 << self.idx_bits
        spb = 2 * lanes
        lookahead = -(-(2 * d - 2) // spb)
        win_beats = -(-(4 * w_max) // spb)
        engine_lag = win_beats + lookahead + 14 + 2
        self.dl_cycles = engine_lag + 24 + 1


class Grant:
    def __init__(self, src, start, length, half):
        self.src = src & 0xFF
        self.start = start % TS_MOD
        self.length = length & 0xFFFF
        self.half = half & 0xFF

    def word(self):
        return self.src | (self.start << 8) | (self.length << 40) | (self.half << 56)


class Model:
    """Ingress as the specification sees it, one call per cycle."""

    def __init__(self, p):
        self.p = p
        self.reset()

    def reset(self):
        self.now = None
        self.queue = []
        self.prev = None
        self.seq = 0
        self.beats = {}

    def first_beat(self, g):
        return ((g.start - g.half - SPAN_BEFORE) % TS_MOD) // self.p.lanes

    def last_beat(self, g):
        lanes = self.p.lanes
        return (((g.start + g.half + SPAN_AFTER) % TS_MOD) // lanes
                + -(-g.length // lanes)) % self.p.idx_mod

    def tready(self):
        return self.now is not None and self.now >= 1 and len(self.queue) < GRANTS

    def refusal(self, g):
        p = self.p
        if g.length < p.d or g.half < 1 or g.half > p.w_max:
            return "range"
        if signed(self.first_beat(g) - self.now, p.idx_bits) < GRANT_LEAD:
            return "late"
        if self.prev is not None:
            prev_start, prev_last = self.prev
            if signed(g.start - prev_start, TS_BITS) <= 0:
                return "order"
            if signed(self.first_beat(g) - prev_last, p.idx_bits) < SPAN_GAP:
                return "overlap"
        return None

    def step(self, rst_n, tvalid, token, gvalid, grant):
        p = self.p
        out = {"chk": 0, "tready": 0, "now": 0, "bv": 0, "bkind": 0, "btok": 0, "bidx": 0,
               "ws": 0, "seq": 0, "grant": 0, "fb": 0, "lb": 0, "dlv": 0, "dlkind": 0,
               "dltok": 0, "dlidx": 0, "events": 0, "taken": 0}
        if not rst_n:
            self.reset()
            return out
        if self.now is None:
            self.now = 0
        now = self.now
        out["chk"] = 1
        out["now"] = (now * p.lanes) % TS_MOD
        ready = self.tready()
        out["tready"] = int(ready)

        # registered beat
        if now >= 1:
            valid, tok = self.beats[now - 1]
            out.update(bv=1, bkind=int(valid), btok=tok, bidx=(now - 1) % p.idx_mod)

        # hand-over in the cycle after beat FB was at the port
        if now >= 1:
            due = [e for e in self.queue if e["fb"] == (now - 1) % p.idx_mod]
            for e in self.queue:
                if signed(e["fb"] - (now - 1), p.idx_bits) < 0:
                    sys.exit(f"model: entry {e['seq']} passed its first beat")
            if due:
                if due[0] is not self.queue[0] or len(due) > 1:
                    sys.exit("model: hand-over out of order")
                e = due[0]
                out.update(ws=1, seq=e["seq"], grant=e["grant"].word(), fb=e["fb"], lb=e["lb"])

        # delay line
        b = now - p.dl_cycles
        if b >= 0:
            valid, tok = self.beats[b]
            out.update(dlv=1, dlkind=int(valid), dltok=tok, dlidx=b % p.idx_mod)

        # grant checks
        events = {}
        if gvalid and ready:
            out["taken"] = 1
            reason = self.refusal(grant)
            if reason is None:
                events["grant"] = 1
                entry = {"seq": self.seq, "grant": grant, "fb": self.first_beat(grant),
                         "lb": self.last_beat(grant)}
                self.seq = (self.seq + 1) % SEQ_MOD
                self.prev = (grant.start, entry["lb"])
                self.queue.append(entry)
            else:
                events[reason] = 1
        if not tvalid:
            events["gap"] = 1
        out["events"] = sum(1 << i for i, name in enumerate(EVENTS) if events.get(name))

        if out["ws"]:
            self.queue.pop(0)
        self.beats[now] = (tvalid, token)
        self.beats.pop(now - p.dl_cycles - 2, None)
        self.now = now + 1
        return out


class Run:
    """Cycle loop: a scenario offers grants, the model answers, lines are kept."""

    def __init__(self, p, rng, gap_rate=0.0):
        self.p = p
        self.rng = rng
        self.model = Model(p)
        self.gap_rate = gap_rate
        self.lines = []
        self.held = None
        self.counts = {}

    def cycle(self, rst_n=1, offer=None, tvalid=None):
        """offer(model) gives a new grant or None; a grant once shown is held until taken."""
        rng = self.rng
        if tvalid is None:
            tvalid = int(rng.random() >= self.gap_rate)
        token = int(rng.integers(0, 1 << 32))
        if not rst_n:
            self.held = None
        elif self.model.now is None:
            self.model.now = 0
        if rst_n and self.held is None and offer is not None:
            self.held = offer(self.model)
        gvalid = int(self.held is not None and rst_n == 1)
        grant = self.held if gvalid else Grant(*(int(v) for v in rng.integers(0, 1 << 16, 4)))
        out = self.model.step(rst_n, tvalid, token, gvalid, grant)
        if out["taken"]:
            reason = "accept"
            for i, name in enumerate(EVENTS[:5]):
                if out["events"] >> i & 1:
                    reason = name if i else "accept"
            self.counts[reason] = self.counts.get(reason, 0) + 1
            self.held = None
        self.lines.append((rst_n, tvalid, token, gvalid, grant.word(), out))
        return out

    def idle(self, count, rst_n=1):
        for _ in range(count):
            self.cycle(rst_n=rst_n)

    def take(self, make, limit=400):
        """Offer one grant and run until it is taken, returning its event mask."""
        made = []

        def offer(model):
            if made:
                return None
            made.append(1)
            return make(model)

        for _ in range(limit):
            out = self.cycle(offer=offer)
            if out["taken"]:
                return out["events"]
        sys.exit("scenario: a grant was never taken")

    def drain(self, limit=2000):
        """Run until the queue is empty and the last accepted span has passed the port."""
        model = self.model
        for _ in range(limit):
            if not model.queue and (model.prev is None or signed(
                    model.now - model.prev[1] - SPAN_GAP, model.p.idx_bits) > 0):
                return
            self.cycle()
        sys.exit("scenario: the queue never drained")

    def write(self, path):
        p = self.p
        with open(path, "w") as handle:
            handle.write(f"{p.lanes} {p.w_max} {p.d} {p.dl_cycles} {len(self.lines)}\n")
            for rst_n, tvalid, token, gvalid, word, o in self.lines:
                handle.write(
                    f"{rst_n} {tvalid} {token:08x} {gvalid} {word:016x} "
                    f"{o['chk']} {o['tready']} {o['now']:08x} "
                    f"{o['bv']} {o['bkind']} {o['btok']:08x} {o['bidx']:x} "
                    f"{o['ws']} {o['seq']:x} {o['grant']:016x} {o['fb']:x} {o['lb']:x} "
                    f"{o['dlv']} {o['dlkind']} {o['dltok']:08x} {o['dlidx']:x} "
                    f"{o['events']:03x}\n")


# grants placed relative to the model's state

def at_lead(model, lead, length=None, half=None, src=1, offset=0):
    """A grant whose first span beat is lead beats after the beat at the port."""
    p = model.p
    length = p.d if length is None else length
    half = 1 if half is None else half
    start = (model.now + lead) * p.lanes + half + SPAN_BEFORE + offset
    return Grant(src, start, length, half)


def after_prev(model, gap, length=None, half=None, src=2, offset=0):
    """A grant whose first span beat is gap beats after the last accepted span's last beat."""
    p = model.p
    length = p.d if length is None else length
    half = 1 if half is None else half
    _, prev_last = model.prev
    start = (prev_last + gap) * p.lanes + half + SPAN_BEFORE + offset
    return Grant(src, start, length, half)


def expect(run, make, want):
    events = run.take(make)
    names = [name for i, name in enumerate(EVENTS[:5]) if events >> i & 1]
    if names != [want]:
        line = sys._getframe(1).f_lineno
        sys.exit(f"scenario line {line}: expected {want}, model gave {names}")


def scenario_checks(run):
    p = run.p
    run.idle(3, rst_n=0)
    run.idle(4)

    # first grant after reset has no order or overlap check
    expect(run, lambda m: at_lead(m, 6, half=p.w_max), "grant")

    # range on both sides of every limit
    expect(run, lambda m: after_prev(m, 5, length=p.d - 1), "range")
    expect(run, lambda m: after_prev(m, 5, half=0), "range")
    expect(run, lambda m: after_prev(m, 5, half=p.w_max + 1), "range")
    expect(run, lambda m: after_prev(m, 5, half=255), "range")
    expect(run, lambda m: after_prev(m, 5, length=p.d, half=p.w_max), "grant")
    run.drain()
    expect(run, lambda m: at_lead(m, 5, length=p.d, half=1), "grant")

    # late limit on both sides, with the offset inside the beat at both ends
    run.drain()
    expect(run, lambda m: at_lead(m, 1, offset=p.lanes - 1), "late")
    expect(run, lambda m: at_lead(m, 2), "grant")
    run.drain()
    expect(run, lambda m: at_lead(m, 2, offset=p.lanes - 1, half=p.w_max), "grant")
    run.drain()
    expect(run, lambda m: at_lead(m, 0), "late")
    expect(run, lambda m: at_lead(m, -1), "late")
    expect(run, lambda m: at_lead(m, 2, offset=-1), "late")

    # span gap on both sides, against the last accepted grant
    expect(run, lambda m: at_lead(m, 4), "grant")
    expect(run, lambda m: after_prev(m, 3), "grant")
    expect(run, lambda m: after_prev(m, 2, offset=p.lanes - 1), "overlap")
    expect(run, lambda m: after_prev(m, 3, half=p.w_max, length=3 * p.lanes + 1), "grant")
    expect(run, lambda m: after_prev(m, 3, offset=-1), "overlap")
    expect(run, lambda m: after_prev(m, 0), "overlap")

    # order, at equal and earlier times, and just after
    def same_start(m):
        return Grant(3, m.prev[0], p.d, 1)

    def earlier_start(m):
        return Grant(3, m.prev[0] - 1, p.d, 1)

    def next_start(m):
        return Grant(3, m.prev[0] + 1, p.d, 1)

    expect(run, same_start, "order")
    expect(run, earlier_start, "order")
    expect(run, next_start, "overlap")

    # precedence: range over late, late over order, order over overlap
    expect(run, lambda m: at_lead(m, 0, length=p.d - 1), "range")
    expect(run, lambda m: at_lead(m, 1, half=0), "range")
    expect(run, lambda m: at_lead(m, 1), "late")
    expect(run, lambda m: at_lead(m, -5, half=p.w_max + 1), "range")
    expect(run, same_start, "order")

    # back to back: the second grant sees the first as the last accepted one
    run.drain()
    run.idle(2)
    taken = []

    def pair(m):
        if not taken:
            taken.append(1)
            return at_lead(m, 8)
        if len(taken) == 1:
            taken.append(1)
            return after_prev(m, 2)
        if len(taken) == 2:
            taken.append(1)
            return after_prev(m, 3)
        return None

    for _ in range(6):
        run.cycle(offer=pair)

    # a refused grant leaves the reference alone
    expect(run, lambda m: after_prev(m, 4, length=1), "range")
    expect(run, lambda m: after_prev(m, 3), "grant")
    run.drain()
    run.idle(p.dl_cycles + 4)


def scenario_full(run):
    p = run.p
    run.idle(2, rst_n=0)
    run.idle(2)
    count = [0]

    # sixteen grants far enough ahead to stay queued, then more held at tready low
    def far(m):
        count[0] += 1
        if m.prev is None:
            return at_lead(m, 40)
        return after_prev(m, 3 + (count[0] % 3))

    for _ in range(300):
        run.cycle(offer=far)
        if count[0] > 40 and not run.model.queue:
            break

    # refused grants at a full queue wait like the others
    for _ in range(20):
        run.cycle(offer=lambda m: at_lead(m, 60))
    count[0] = 0

    def dense(m):
        count[0] += 1
        if count[0] % 4 == 0:
            return at_lead(m, 1)
        return after_prev(m, 3)

    for _ in range(400):
        run.cycle(offer=dense)
    run.drain()
    run.idle(p.dl_cycles + 4)


def scenario_wrap(run):
    p = run.p
    half_idx = 1 << (p.idx_bits - 1)
    run.idle(2, rst_n=0)
    run.idle(3)

    # grants whose times lie just under 2^32, far behind the timestamp
    expect(run, lambda m: Grant(4, TS_MOD - 1, p.d, 1), "late")
    expect(run, lambda m: Grant(4, TS_MOD - 3 * p.lanes, p.d, p.w_max), "late")

    # a lead of 2^(IDX_W-1) is in the past by signed difference, one less is the largest
    expect(run, lambda m: at_lead(m, half_idx), "late")
    expect(run, lambda m: at_lead(m, half_idx + 5), "late")
    expect(run, lambda m: at_lead(m, half_idx - 1, offset=p.lanes - 1), "grant")

    # that window stays queued, and every later grant is refused against it
    expect(run, lambda m: Grant(6, m.prev[0] + 1, p.d, 1), "overlap")
    expect(run, lambda m: at_lead(m, 30), "order")
    expect(run, lambda m: after_prev(m, 3, length=0xFFFF), "late")
    for _ in range(20):
        run.cycle(offer=lambda m: at_lead(m, 30))

    # mid-traffic reset with the far window queued
    run.idle(3, rst_n=0)
    run.idle(2)
    expect(run, lambda m: at_lead(m, 4, half=p.w_max), "grant")
    expect(run, lambda m: after_prev(m, 3), "grant")
    run.drain()

    # T0 differences of 2^31 from the last accepted grant, once its span has passed
    expect(run, lambda m: Grant(5, m.prev[0] + (1 << 31), p.d, 1), "order")
    expect(run, lambda m: Grant(5, m.prev[0] - (1 << 31) + 1, p.d, 1), "order")
    expect(run, lambda m: Grant(5, m.prev[0] + (1 << 31) - 1, p.d, 1), "grant")
    expect(run, lambda m: Grant(6, m.prev[0] + 1, p.d, 1), "overlap")
    run.idle(p.dl_cycles)

    run.idle(2, rst_n=0)
    run.idle(2)
    expect(run, lambda m: at_lead(m, 3), "grant")
    run.drain()
    run.idle(p.dl_cycles + 4)


def random_grant(model, rng):
    p = model.p
    kind = rng.random()
    half = int(rng.integers(1, p.w_max + 1))
    length = int(rng.choice([p.d, p.d + 1, int(rng.integers(p.d, 6 * p.lanes + 1))]))
    offset = int(rng.integers(0, p.lanes))
    if model.prev is None or kind < 0.1:
        return at_lead(model, int(rng.integers(2, 12)), length, half, int(rng.integers(0, 256)),
                       offset)
    if kind < 0.15:
        return at_lead(model, int(rng.integers(-20, 2)), length, half, 7, offset)
    if kind < 0.2:
        return after_prev(model, int(rng.integers(3, 8)), int(rng.integers(0, p.d)), half, 8,
                          offset)
    if kind < 0.25:
        return Grant(9, model.prev[0] - int(rng.integers(0, 500)), length, half)
    gap = int(rng.integers(0, 3)) if kind < 0.35 else int(rng.integers(3, 10))
    grant = after_prev(model, gap, length, half, int(rng.integers(0, 256)), offset)
    if signed(model.first_beat(grant) - model.now, p.idx_bits) < GRANT_LEAD and rng.random() < 0.8:
        return at_lead(model, int(rng.integers(2, 6)), length, half, 10, offset)
    return grant


def traffic(run, cycles, grant_rate):
    rng = run.rng
    for _ in range(cycles):
        run.cycle(offer=lambda m: random_grant(m, rng) if rng.random() < grant_rate else None)


def scenario_random(run, cycles, resets):
    p = run.p
    rng = run.rng
    run.idle(3, rst_n=0)
    for _ in range(resets + 1):
        traffic(run, cycles // (resets + 1), 0.3)
        # reset only with grants queued
        for _ in range(200):
            if len(run.model.queue) >= 2:
                break
            run.cycle(offer=lambda m: random_grant(m, rng))
        run.idle(int(rng.integers(1, 4)), rst_n=0)
    traffic(run, 30, 0.3)
    run.drain()
    run.idle(p.dl_cycles + 4)


def scenario_reset(run):
    p = run.p
    rng = run.rng
    run.idle(3, rst_n=0)
    traffic(run, 60, 0.5)
    for _ in range(200):
        if len(run.model.queue) >= 3:
            break
        run.cycle(offer=lambda m: random_grant(m, rng))

    # a grant waits through reset and is taken in the second cycle after it
    run.cycle(rst_n=0)
    for _ in range(3):
        out = run.cycle(rst_n=0)
        assert not out["tready"]
    made = []

    def once(m):
        if made:
            return None
        made.append(1)
        return at_lead(m, 2)

    # the grant is shown from the first cycle after reset, where tready is low
    for _ in range(3):
        run.cycle(offer=once)

    # one-cycle reset in a burst of grants, with gaps in the stream
    run.gap_rate = 0.3
    traffic(run, 40, 0.6)
    run.cycle(rst_n=0)
    traffic(run, p.dl_cycles + 20, 0.6)
    run.gap_rate = 0.0
    traffic(run, 40, 0.4)
    run.drain()
    run.idle(p.dl_cycles + 4)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=("checks", "full", "wrap", "random", "reset"))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--w-max", type=int, default=128)
    parser.add_argument("--d", type=int, default=128)
    parser.add_argument("--cycles", type=int, default=1500)
    parser.add_argument("--resets", type=int, default=1)
    parser.add_argument("--gaps", type=float, default=0.1)
    args = parser.parse_args()

    p = Params(args.lanes, args.w_max, args.d)
    run = Run(p, np.random.default_rng(args.seed))
    if args.scenario == "checks":
        scenario_checks(run)
    elif args.scenario == "full":
        scenario_full(run)
    elif args.scenario == "wrap":
        scenario_wrap(run)
    elif args.scenario == "random":
        run.gap_rate = args.gaps
        scenario_random(run, args.cycles, args.resets)
    else:
        scenario_reset(run)
    run.write(args.out)
    counts = " ".join(f"{k}={v}" for k, v in sorted(run.counts.items()))
    print(f"{args.scenario}: {len(run.lines)} cycles, grants {counts}")


if __name__ == "__main__":
    main()
