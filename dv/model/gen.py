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

CASES = os.path.join(os.path.dirname(HERE), "tests", "cases")
HEX = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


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
    module = load_case(case)
    built = module.build(params, seed)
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
    print(f"{args.case}: {sc.now} cycles, {len(model.bursts)} bursts, {beats} output beats, "
          f"{len(sc.apb)} APB ops, mode {sc.mode}")


if __name__ == "__main__":
    main()
