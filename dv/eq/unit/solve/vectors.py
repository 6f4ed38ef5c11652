#!/usr/bin/env python3
"""Stimulus and expected results of the bcr_eq_solve unit testbench.

The testbench plays the ingress, the read stream and the register side. Admission, job
starts, drops and slot releases come from the schedule of the reference model, and the
choice of each burst's set follows the fallback rules of the interface specification."""
import argparse
import bisect
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "eq" / "model"))

from eqmodel import schedule  # noqa: E402
from eqparams import EqParams  # noqa: E402

REASON_NONE, REASON_QUALITY, REASON_SHORT, REASON_BUSY = 0, 1, 2, 3
KIND_NEW, KIND_STORED, KIND_IDENTITY = 0, 1, 2
TBL_READ, TBL_WRITE, TBL_INVAL = 1, 2, 3

RESET_CYCLES = 4
FIRST_RESET = 5
# no table command on an entry this close to a choice of set on it, nor to a reset
CLEAR = 8
APB_GAP = 8


class Burst:
    pass


def new_burst(p, rng, c, kind, srcs):
    b = Burst()
    b.c = c
    b.src = rng.choice(srcs)
    b.t = rng.choice([t for t in range(p.t_min, p.t_max + 1, p.t_step)])
    b.m = rng.randint(1, p.m_max)
    if kind == "long":
        b.length = b.t + p.half + rng.randint(0, 2 * p.lanes)
    elif kind == "short_len":
        b.length = b.t + rng.randint(0, p.half - 1)
    else:
        low = p.lanes + 1 if b.t > p.lanes else 1
        b.length = rng.randint(low, b.t - 1)
    beats = -(-b.length // p.lanes)
    b.last = c + beats - 1
    b.amp = rng.randint(1, 255)
    b.lam = rng.getrandbits(20)
    b.thr = rng.getrandbits(16)
    b.bank = rng.getrandbits(1)
    b.rseed = rng.getrandbits(30)
    b.pseed = rng.getrandbits(30)
    b.step = rng.getrandbits(32)
    b.fit = int(rng.random() < 0.75)
    b.quality = rng.getrandbits(16)
    return b


def length_kind(rng, mix):
    roll = rng.random()
    if roll < mix[0]:
        return "long"
    if roll < mix[0] + mix[1]:
        return "short_len"
    return "short_train"


def make_bursts(p, rng, scenario, count):
    """bursts in cycle order and the reset spans, (first cycle, cycles)"""
    srcs = [rng.getrandbits(8) for _ in range(5)]
    bursts, resets = [], [(0, FIRST_RESET)]
    c = FIRST_RESET + rng.randint(0, 3)
    mix = (0.7, 0.15, 0.15)
    reset_at = None
    if scenario == "reset":
        reset_at = count // 2
    while len(bursts) < count:
        if reset_at is not None and len(bursts) == reset_at:
            start = bursts[-1].c + rng.randint(1, 120)
            resets.append((start, RESET_CYCLES))
            c = max(c, start + RESET_CYCLES + rng.choice([0, 0, 1, 5]))
        if scenario == "deadline":
            # A alone on an idle engine, then B on either side of the cycle that lets it start
            a = new_burst(p, rng, c, "long", srcs)
            bursts.append(a)
            b_probe = new_burst(p, rng, 0, "long", srcs)
            tb_a = a.t // p.lanes
            edge = tb_a + 3 + p.acq_cycles(a.t, a.m) + p.acq_cycles(b_probe.t, b_probe.m) - p.delay_limit
            gap = max(3, a.last - a.c + 1, edge + rng.randint(-3, 3))
            b = new_burst(p, rng, c + gap, "long", srcs)
            for name in ("t", "m", "length"):
                setattr(b, name, getattr(b_probe, name))
            b.last = b.c + -(-b.length // p.lanes) - 1
            bursts.append(b)
            c = b.last + 1
            if rng.random() < 0.5:
                # a third burst finds both slots taken
                extra = new_burst(p, rng, max(b.c + 3, b.last + 1), length_kind(rng, mix), srcs)
                bursts.append(extra)
                c = extra.last + 1
            c += p.acq_max + p.delay_limit // 2 + rng.randint(0, 40)
            continue
        kind = length_kind(rng, mix)
        b = new_burst(p, rng, c, kind, srcs)
        bursts.append(b)
        if scenario == "dense":
            # bursts of up to three beats, three cycles apart, keep the queue near its fullest
            b.t = rng.choice([t for t in (64, 128) if t <= p.t_max])
            b.length = rng.randint(1, 3 * p.lanes)
            b.last = c + -(-b.length // p.lanes) - 1
            c += 3
            continue
        if scenario == "short" and kind == "short_train" and rng.random() < 0.8:
            # the next first beat on either side of the release of this slot
            c = max(c + 3, b.last + 3 + rng.choice([-1, 0, 0, 1]))
            continue
        roll = rng.random()
        if roll < 0.4:
            gap = 3
        elif roll < 0.7:
            gap = rng.randint(3, 12)
        else:
            gap = rng.randint(20, 260)
        c = max(c + gap, b.last + 1)
    return bursts, resets


def simulate(p, bursts, resets, train_all):
    """schedule, sets and slot states of the whole run"""
    limit = p.delay_limit
    reset_starts = sorted(start for start, _ in resets if start > 0)

    def cut_of(cycle):
        for start in reset_starts:
            if start > cycle:
                return start
        return None

    # segments between resets
    segments = {}
    for b in bursts:
        b.cut = cut_of(b.c)
        segments.setdefault(b.cut, []).append(b)
    seg_start = {}
    for start, cycles in resets:
        seg_start[cut_of(start)] = start + cycles
    for cut, members in segments.items():
        plan = schedule(p, [dict(c=b.c, t=b.t, m=b.m, length=b.length, last=b.last) for b in members])
        base = seg_start[cut]
        for seq, (b, entry) in enumerate(zip(members, plan)):
            b.plan = entry
            b.seq = seq % (1 << p.seq_w)
            b.tfirst = (b.c - base) % (1 << p.eq_ts_w)

    def before_cut(b, cycle):
        return cycle is not None and (b.cut is None or cycle < b.cut)

    events = []
    for b in bursts:
        plan = b.plan
        tb = b.t // p.lanes
        if before_cut(b, b.c + 2):
            events.append((b.c + 2, "D", [b.seq, b.src, int(plan["admitted"]), plan["slot"] or 0, b.t, b.m,
                                          b.amp, b.lam, b.thr, b.bank, b.tfirst]))
        if plan["admitted"] or train_all:
            if b.length >= b.t:
                train = (b.c + tb + 2, [b.seq, plan["slot"] or 0, int(b.length < b.t + p.half), 0])
            else:
                train = (b.last + 3, [b.seq, plan["slot"] or 0, 1, 1])
            if before_cut(b, train[0]):
                events.append((train[0], "T", train[1]))
        b.ran = before_cut(b, plan["start"]) and before_cut(b, plan["decided"])
        if before_cut(b, plan["start"]):
            events.append((plan["start"], "J", [b.seq, plan["slot"], b.t, b.m, b.amp, b.lam, b.thr, b.bank,
                                                b.rseed, b.pseed, b.step, b.fit, b.quality]))
        b.choice = b.c + limit
    return events


def apb_commands(p, rng, bursts, resets, end, rate):
    """table commands, spaced and away from resets and from choices on the same entry"""
    choices = {}
    for b in bursts:
        choices.setdefault(b.c + p.delay_limit, set()).add(b.src)
    pops = sorted(choices)
    commands = []
    cycle = FIRST_RESET + 2
    while cycle < end - 20:
        ahead = pops[bisect.bisect_right(pops, cycle + 2):][:3]
        if rng.random() < 0.5 and ahead:
            # aim at a pop or the cycles around it
            cycle = rng.choice(ahead) + rng.randint(-2, 2)
        else:
            cycle += rng.randint(APB_GAP, int(APB_GAP / rate))
        if cycle >= end - 20:
            break
        if any(start - CLEAR <= cycle <= start + cycles + CLEAR for start, cycles in resets):
            cycle += CLEAR
            continue
        near = set()
        for pop in range(cycle - CLEAR, cycle + CLEAR + 1):
            near |= choices.get(pop, set())
        srcs = sorted({b.src for b in bursts} - near)
        idx = rng.choice(srcs) if srcs and rng.random() < 0.8 else rng.getrandbits(8)
        if idx in near:
            cycle += 1
            continue
        op = rng.choice([TBL_READ, TBL_READ, TBL_WRITE, TBL_INVAL])
        words = [rng.getrandbits(32) | (1 << 31), rng.getrandbits(32), rng.getrandbits(16)]
        commands.append((cycle, op, idx, words))
        cycle += APB_GAP
    return commands


def choose_sets(p, bursts, resets, commands):
    """sets and records in cycle order, with the table as the specification keeps it"""
    queue = []
    for start, _ in resets:
        queue.append((start, 0, "reset", None))
    for b in bursts:
        if b.cut is None or b.choice < b.cut:
            queue.append((b.choice, 1, "choice", b))
    for command in commands:
        queue.append((command[0], 1, "apb", command))
    queue.sort(key=lambda e: (e[0], e[1]))
    table = {}
    valid = set()
    outputs, answers = [], []
    for cycle, _, kind, item in queue:
        if kind == "reset":
            valid.clear()
        elif kind == "choice":
            b = item
            short = b.length < b.t + p.half
            reliable = b.plan["admitted"] and b.ran and not short and b.fit
            if reliable:
                chosen = (0, ((b.rseed ^ b.lam) & ((1 << p.gj_w) - 1), b.pseed, b.thr))
                table[b.src] = chosen
                valid.add(b.src)
                set_kind = KIND_NEW
            elif b.src in valid:
                chosen = table[b.src]
                set_kind = KIND_STORED
            else:
                chosen = (1, (0, 0, 0))
                set_kind = KIND_IDENTITY
            if short:
                reason = REASON_SHORT
            elif not b.ran:
                reason = REASON_BUSY
            elif not reliable:
                reason = REASON_QUALITY
            else:
                reason = REASON_NONE
            quality = b.quality if b.ran else 0
            step = b.step if b.ran else 0
            out_cycle = b.c + p.eq_delay_beats - p.set_lead
            if b.cut is None or out_cycle < b.cut:
                outputs.append((out_cycle, "O", [b.seq, b.src, reason, set_kind, quality, step, chosen[0],
                                                 *chosen[1]]))
        else:
            _, op, idx, words = item
            answer = [op, idx, *words]
            if op == TBL_READ:
                entry = table[idx] if idx in valid else (1, (0, 0, 0))
                answer += [int(idx in valid), entry[0], *entry[1]]
            else:
                answer += [0, 1, 0, 0, 0]
                if op == TBL_WRITE:
                    table[idx] = (0, tuple(words))
                    valid.add(idx)
                else:
                    valid.discard(idx)
            answers.append((cycle, "A", answer))
    return outputs + answers


def slot_states(p, bursts, resets, end):
    """expected o_slot_free and the cycles where it is checked"""
    slots = p.eq_slots
    free = [[1] * (end + 1) for _ in range(slots)]
    care = [[1] * (end + 1) for _ in range(slots)]
    for b in bursts:
        plan = b.plan
        if not plan["admitted"]:
            continue
        stop = plan["release"] if plan["release"] is not None else end
        if b.cut is not None:
            stop = min(stop, b.cut - 1)
        for y in range(b.c + 2, min(stop, end) + 1):
            free[plan["slot"]][y] = 0
        # no first beat can come in the two cycles after one
        for y in (b.c + 2, b.c + 3):
            if y <= end:
                care[plan["slot"]][y] = 0
    for start, cycles in resets:
        for y in range(start, min(start + cycles, end + 1)):
            for slot in range(slots):
                care[slot][y] = 0
    lines, previous = [], None
    for y in range(end + 1):
        state = (sum(free[s][y] << s for s in range(slots)), sum(care[s][y] << s for s in range(slots)))
        if state != previous:
            lines.append((y, "F", list(state)))
            previous = state
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", choices=["mixed", "deadline", "short", "table", "reset", "dense"])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=120)
    parser.add_argument("--m-max", type=int, default=16)
    parser.add_argument("--train", choices=["all", "admitted"], default="all",
                        help="bursts that get a training report: every accepted one, or the admitted "
                             "ones only")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    p = EqParams(m_max=args.m_max)

    bursts, resets = make_bursts(p, rng, args.scenario, args.bursts)
    end = max(b.c for b in bursts) + p.eq_delay_beats + 40
    events = simulate(p, bursts, resets, args.train == "all")
    rate = 0.5 if args.scenario == "table" else 0.15
    commands = apb_commands(p, rng, bursts, resets, end, rate)
    events += choose_sets(p, bursts, resets, commands)
    events += slot_states(p, bursts, resets, end)
    events.sort(key=lambda e: (e[0], e[1]))

    counts = {}
    with open(args.out, "w") as handle:
        handle.write(f"E {end}\n")
        for start, cycles in resets:
            handle.write(f"R {start} {cycles}\n")
        for cycle, tag, values in events:
            counts[tag] = counts.get(tag, 0) + 1
            handle.write(f"{tag} {cycle} " + " ".join(str(int(v)) for v in values) + "\n")
    kinds = {}
    for b in bursts:
        key = ("started" if b.plan["start"] is not None else "dropped" if b.plan["drop"] is not None
               else "admitted" if b.plan["admitted"] else "refused")
        kinds[key] = kinds.get(key, 0) + 1
    print(f"{len(bursts)} bursts {kinds}, lines {counts}")


if __name__ == "__main__":
    main()
