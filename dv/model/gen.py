#!/usr/bin/env python3
import argparse
import importlib.util
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from params import Params  # noqa: E402
from refmodel import MARGIN, Model  # noqa: E402
from scenario import Scenario, legal_m, legal_n, new_channel, noise_burst, outcome_note, \
    plan_scenario, random_word, signal_burst  # noqa: E402

CASES = os.path.join(os.path.dirname(HERE), "tests", "cases")
HEX = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def reset_sweep(p, seed):
    sc = Scenario(p, seed, "reset_sweep")
    channel = new_channel(seed, "reset_sweep")
    count = p.n_reset + 3 * p.lanes
    beats = -(-count // p.lanes)
    first_out = p.delay_beats + p.sync_span // p.lanes + 48
    sc.reset(4)

    # Every burst starts in the first cycle after a reset, with the settings at their reset
    # values, and is cut by a reset of one cycle at the next offset from its first beat.
    for index, offset in enumerate(range(p.delay_beats - 16, first_out + beats + 16)):
        sc.read(sc.now, "EST_CFG")
        sc.write(sc.now + 2, "IRQ_EN", 0xFF)
        sym, _ = signal_burst(channel, count, 12.0, sync_word=0)
        start = sc.burst(sym, src=1 + index % 8)
        sc.until(start + offset)
        sc.reset(1)

    # a burst that leaves whole
    sc.read(sc.now, "EST_CFG")
    sym, _ = signal_burst(channel, count, 12.0, sync_word=0)
    start = sc.burst(sym, src=9)
    sc.until(start + p.job_cycles(p.n_reset, p.m_reset) + 16)
    sc.end_checks()
    sc.read(None, "TBL_VALID0")
    return sc


def contest(p, seed):
    channel = new_channel(seed, "contest")
    rng = channel.rng
    lanes = p.lanes
    word = random_word(rng)
    m_long = legal_m(p, [16])[-1] if legal_m(p, [16]) else p.m_max
    configs = [(n, m_long) for n in legal_n(p, [512, 1024])]
    configs += [(p.n_min, m) for m in legal_m(p, [1, 2, 4])]
    plan = []
    beats = 0

    # Bursts of 1 to 4 beats go between windows of N symbols, first beats 3 to 70 cycles
    # apart, so that the slots, the contexts and the order of ends are contested.
    for n, m in configs * 2:
        quiet = p.delay_beats + 2 * p.job_cycles(p.n_max, p.m_max)
        plan.append({"writes": [("EST_CFG", n | (m << 16))], "pre": quiet})
        for _ in range(24):
            if rng.random() < 0.5:
                count = int(rng.integers(1, 4 * lanes + 1))
            else:
                count = n + int(rng.integers(0, 3)) * lanes
            spacing = int(rng.choice([int(rng.integers(3, 12)), int(rng.integers(3, 71))]))
            sym = signal_burst(channel, count, 15.0, sync_word=word)[0]
            plan.append({"sym": sym, "src": int(rng.integers(0, 16)), "gap": max(0, spacing - beats)})
            beats = -(-count // lanes)

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        sc.idle(p.delay_beats + 2 * p.job_cycles(p.n_max, p.m_max) + 4 * lanes)
        sc.end_checks()

    sc, model = plan_scenario(p, seed, "contest", plan, setup, finish)
    sc.notes.append(outcome_note(model))
    return sc, model


def apb_unaligned(p, seed):
    sc = Scenario(p, seed, "apb_unaligned")
    channel = new_channel(seed, "apb_unaligned")
    step = int(sc.rng.integers(1 << 20, 1 << 24))
    sc.reset(4)
    cycle = 6

    # Reads and writes with address bits 1:0 set, each read back at the word address. IRQ_EN
    # is cleared again at its word address, the only one at which the testbench follows it.
    accesses = [("R", 0x001), ("R", 0x003), ("R", 0x002),
                ("W", 0x403, step), ("R", 0x400), ("R", 0x401), ("R", 0x080),
                ("W", 0x009, p.n_min | (4 << 16)), ("R", 0x008),
                ("W", 0x01E, 0xA5), ("R", 0x01C), ("R", 0x01F), ("W", 0x01C, 0),
                ("W", 0x5FE, 0x1234), ("R", 0x5FC), ("R", 0x08F),
                ("W", 0x031, 1), ("R", 0x03E)]
    for access in accesses:
        if access[0] == "W":
            sc.write(cycle, access[1], access[2])
        else:
            sc.read(cycle, access[1])
        cycle += 3
    sc.write(cycle, 0x00F, 0x1000, strb=0x3)
    sc.read(cycle + 3, 0x00C)

    # a noise burst from source 0 falls back to the step written at 0x403
    sc.until(cycle + 40)
    start = sc.burst(noise_burst(channel, p.n_min), src=0)
    sc.until(start + p.delay_beats + p.job_cycles(p.n_max, p.m_max) + 64)
    sc.end_checks()
    return sc


LOCAL_CASES = {"reset_sweep": reset_sweep, "contest": contest, "apb_unaligned": apb_unaligned}


def load_case(name):
    path = os.path.join(CASES, name + ".py")
    if not os.path.isfile(path):
        raise SystemExit(f"unknown case {name}")
    spec = importlib.util.spec_from_file_location("case_" + name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def beats_hex(beats):
    beats = np.asarray(beats, dtype=np.int64)
    if beats.size == 0:
        return []
    count = beats.shape[0]
    words = ((beats[:, 1::2, :] & 0x3FF) << 10) | (beats[:, 0::2, :] & 0x3FF)
    words = words[:, ::-1, ::-1].reshape(count, -1)
    digits = (words[..., None] >> np.array([16, 12, 8, 4, 0])) & 0xF
    chars = HEX[digits].reshape(count, -1)
    return [row.tobytes().decode() for row in chars]


def write_stim(p, sc, path):
    user_digits = -(-p.tuser_in_w // 4)
    data = beats_hex(np.stack(sc.beat_store)) if sc.beat_store else []
    zero = "0" * (p.beat_w // 4)
    lines = [f"# case {sc.name} seed {sc.seed} lanes {p.lanes} n_max {p.n_max} m_max {p.m_max}",
             "# rst_n tvalid tlast tuser tdata tready"]
    lines += [f"# {note}" for note in sc.notes]
    for k in range(sc.now):
        ref = sc.beat_ref[k]
        lines.append(f"{sc.rst_n[k]} {sc.tvalid[k]} {sc.tlast[k]} {sc.tuser[k]:0{user_digits}x} "
                     f"{data[ref] if ref >= 0 else zero} {sc.tready[k]}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_expected(p, model, path):
    user_digits = p.tuser_out_w // 4
    segments = model.expected_beats()
    resets = model.resets
    lines = []
    for index, beats in enumerate(segments):
        if index == 0 and resets and resets[0] == 0:
            continue
        if beats:
            data = beats_hex(np.stack([b[2] for b in beats]))
            lines += [f"{last} {user:0{user_digits}x} {text}" for (last, user, _), text in zip(beats, data)]
        if index < len(resets):
            lines.append("R")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + ("\n" if lines else ""))


def write_bursts(p, model, path):
    resets = [r for r in model.resets if r > 0]
    first_segment = 1 if model.resets and model.resets[0] == 0 else 0
    limit = resets[0] - MARGIN if resets else None
    lines = []
    for burst in model.bursts:
        if burst.segment != first_segment:
            continue
        if limit is not None and burst.t0 + p.delay_beats >= limit:
            continue
        lines.append(f"{burst.seq} {burst.t0} {burst.window_last} {burst.latency_limit}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + ("\n" if lines else ""))


def write_pushes(p, model, path):
    # the push cycle of every burst's result at the input port, for check_pushes.py
    lines = [f"# delay_beats {p.delay_beats}"]
    lines += [f"{burst.segment} {burst.t0} {burst.result_push} {int(burst.estimated)}"
              for burst in model.bursts]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_apb(sc, path):
    lines = []
    for op in sc.apb:
        when = "end" if op.cycle is None else str(op.cycle)
        if op.kind == "W":
            line = f"{when} W {op.addr:03x} {op.data:08x} {op.pslverr}"
            if op.strb != 0xF:
                line += f" {op.strb:x}"
        else:
            value = "x" if op.expected is None else f"{op.expected:08x}"
            line = f"{when} R {op.addr:03x} {value} {op.pslverr}"
        lines.append(line)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + ("\n" if lines else ""))


def generate(case, seed, params, out):
    build = LOCAL_CASES[case] if case in LOCAL_CASES else load_case(case).build
    built = build(params, seed)
    sc, model = built if isinstance(built, tuple) else (built, Model(params, built).run())
    if not sc.rst_n or sc.rst_n[0]:
        raise SystemExit(f"case {case} must start in reset")
    if model.ambiguous_reads:
        sc.notes.append(f"{model.ambiguous_reads} reads meet burst events and are not compared")
    last_op = max([op.done for op in sc.apb if op.done is not None], default=0)
    sc.until(last_op + 16)
    os.makedirs(out, exist_ok=True)
    write_stim(params, sc, os.path.join(out, "stim.txt"))
    write_expected(params, model, os.path.join(out, "exp.txt"))
    write_bursts(params, model, os.path.join(out, "bursts.txt"))
    write_apb(sc, os.path.join(out, "apb.txt"))
    write_pushes(params, model, os.path.join(out, "push_exp.txt"))
    with open(os.path.join(out, "mode.txt"), "w") as handle:
        handle.write(sc.mode + "\n")
    for name, writer in sc.extra.items():
        text = writer(model)
        with open(os.path.join(out, name), "w") as handle:
            handle.write(text)
    return sc, model


def main():
    parser = argparse.ArgumentParser(description="Bursa-CR top-level vectors")
    parser.add_argument("--case", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--n-max", type=int, default=1024)
    parser.add_argument("--m-max", type=int, default=16)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    params = Params(lanes=args.lanes, n_max=args.n_max, m_max=args.m_max)
    sc, model = generate(args.case, args.seed, params, args.out)
    beats = sum(len(s) for s in model.expected_beats())
    margin = "" if model.worst_margin is None else \
        f", worst result margin {model.worst_margin[0]} cycles at t0 {model.worst_margin[1]}"
    print(f"{args.case}: {sc.now} cycles, {len(model.bursts)} bursts, {beats} output beats, "
          f"{len(sc.apb)} APB ops, mode {sc.mode}{margin}")


if __name__ == "__main__":
    main()
