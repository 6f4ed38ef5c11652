#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, "dv/eq/model")
import eqref  # noqa: E402
from eqparams import EqParams  # noqa: E402

MIXES = ("random", "saturate", "identity", "short", "b2b")


def pack_beat(p, beat):
    # beat (4, LANES): lane l of X at bits 20l, its Q 10 bits higher, Y after all X lanes
    value = 0
    for trib in range(4):
        pol, part = divmod(trib, 2)
        for lane in range(p.lanes):
            pos = pol * p.lanes * 20 + lane * 20 + part * 10
            value |= (int(beat[trib, lane]) & 0x3FF) << pos
    return value


def pack_side(p, first, last, lanes, src, seq, trunc):
    value, pos = 0, 0
    for field, width in ((first, 1), (last, 1), (lanes, p.lane_cnt_w), (src, p.src_w),
                         (seq, p.eq_seq_w), (trunc, 1)):
        value |= (int(field) & ((1 << width) - 1)) << pos
        pos += width
    return value


def pack_set(p, taps):
    value = 0
    for index, tap in enumerate(taps):
        value |= (int(tap) & 0xFFF) << (12 * index)
    return value


def hexw(value, bits):
    return format(value, "0%dx" % ((bits + 3) // 4))


def draw_taps(rng, p, mix):
    if mix == "identity":
        return eqref.identity_set(p.ntaps)
    if mix == "saturate" or rng.random() < 0.15:
        return list(rng.choice([-2048, 2047], p.ntaps_all))
    if rng.random() < 0.15:
        return eqref.identity_set(p.ntaps)
    scale = int(rng.choice([64, 512, 2048]))
    return list(rng.integers(-scale, scale, p.ntaps_all))


def draw_length(rng, p, mix):
    if mix == "short":
        return int(rng.integers(1, 2 * p.lanes + 1))
    if rng.random() < 0.2:
        return int(rng.integers(1, p.lanes + 1))
    return int(rng.integers(1, 10 * p.lanes + 1))


def draw_gap(rng, mix):
    if mix in ("short", "b2b"):
        return 0
    return int(rng.choice([0, 0, 0, 1, 2, 5]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--ntaps", type=int, default=7)
    parser.add_argument("--t-max", type=int, default=512)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=60)
    parser.add_argument("--mix", choices=MIXES, default="random")
    args = parser.parse_args()

    p = EqParams(lanes=args.lanes, ntaps=args.ntaps, t_max=args.t_max)
    rng = np.random.default_rng(args.seed)
    full = 511 if args.mix == "saturate" else None

    # schedule: first beat of each burst at least 3 cycles after the last first beat, after
    # the previous burst's last beat, and SET_LEAD cycles after the set
    cycles = {}
    expect = {}
    cycle = p.set_lead + 1
    prev_first = -10
    for burst in range(args.bursts):
        first = max(cycle + draw_gap(rng, args.mix), prev_first + p.start_spacing)
        length = draw_length(rng, p, args.mix)
        trunc = args.mix != "short" and rng.random() < 0.1
        if trunc:
            length = p.lanes * ((length + p.lanes - 1) // p.lanes)
        beats = (length + p.lanes - 1) // p.lanes
        taps = draw_taps(rng, p, args.mix)
        src = int(rng.integers(0, 256))
        seq = burst % (1 << p.eq_seq_w)
        rec = p.pack_record(dict(seq=seq, src=src, reason=int(rng.integers(0, 4)),
                                 kind=int(rng.integers(0, 3)),
                                 quality=int(rng.integers(0, 1 << 16)),
                                 step=int(rng.integers(0, 1 << 32))))

        if full:
            x = rng.choice([-512, 511], (4, beats * p.lanes))
        else:
            x = rng.integers(-512, 512, (4, beats * p.lanes))
        y = eqref.fir(x[:, :length], taps, p.ntaps)

        cycles.setdefault(first - p.set_lead, {})["set"] = (taps, rec)
        for beat in range(beats):
            last = beat == beats - 1
            count = length - beat * p.lanes if last else p.lanes
            if trunc and last:
                lanes_field = int(rng.integers(0, p.lanes + 1))
            elif last and count == p.lanes:
                lanes_field = int(rng.choice([0, p.lanes]))
            elif last:
                lanes_field = count
            else:
                lanes_field = int(rng.integers(0, p.lanes + 1))
            side = pack_side(p, beat == 0, last, lanes_field, src, seq, trunc and last)
            data = x[:, beat * p.lanes:(beat + 1) * p.lanes]
            cycles.setdefault(first + beat, {})["beat"] = (pack_beat(p, data), side)

            out = np.zeros((4, p.lanes), dtype=np.int64)
            out[:, :count] = y[:, beat * p.lanes:beat * p.lanes + count]
            out_lanes = count if last else 0
            tuser = p.pack_tuser(int(beat == 0), src, out_lanes)
            expect[first + beat + p.fir_pipe] = (pack_beat(p, out), tuser, int(last),
                                                 int(beat == 0), rec if beat == 0 else 0)
        cycle = first + beats
        prev_first = first

    end = max(expect) + 4
    build = Path(args.build)
    with open(build / "fir_stim.txt", "w") as stim:
        stim.write("lanes %d ntaps %d cycles %d\n" % (p.lanes, p.ntaps, end))
        for now in range(end):
            entry = cycles.get(now, {})
            if "beat" in entry:
                data, side = entry["beat"]
                valid = 1
            else:
                data = pack_beat(p, rng.integers(-512, 512, (4, p.lanes)))
                side = int(rng.integers(0, 1 << 20))
                valid = 0
            if "set" in entry:
                taps, rec = entry["set"]
                set_valid = 1
            else:
                taps = list(rng.integers(-2048, 2048, p.ntaps_all))
                rec = int(rng.integers(0, 1 << 62))
                set_valid = 0
            stim.write("%d %s %s %d %s %s\n" % (
                valid, hexw(side, 64), hexw(data, p.beat_w), set_valid,
                hexw(pack_set(p, taps), p.set_w), hexw(rec, p.eq_rec_w)))
    with open(build / "fir_expect.txt", "w") as out:
        out.write("lanes %d ntaps %d cycles %d\n" % (p.lanes, p.ntaps, end))
        for now in range(end):
            if now in expect:
                data, tuser, last, rec_valid, rec = expect[now]
                out.write("1 %s %d %d %s %s\n" % (hexw(tuser, 32), last, rec_valid,
                                                  hexw(rec, p.eq_rec_w), hexw(data, p.beat_w)))
            else:
                out.write("0 %s 0 0 %s %s\n" % (hexw(0, 32), hexw(0, p.eq_rec_w),
                                                hexw(0, p.beat_w)))
    print("fir vectors: %d bursts, %d cycles, %d output beats" % (args.bursts, end, len(expect)))


if __name__ == "__main__":
    main()
