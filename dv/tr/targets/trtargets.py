import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import trchannel  # noqa: E402
import trfloat  # noqa: E402
import trgen  # noqa: E402
import trmodel as tm  # noqa: E402
import trparams  # noqa: E402
import treq  # noqa: E402


class Plan:
    """a scenario of the target tests, with each granted window's truth"""

    def __init__(self, p, seed, name, cycles):
        self.sc = trgen.Scenario(p, seed, name, cycles)
        self.sc.gaps = ()
        self.p = p
        self.windows = []
        self.truths = []

    def burst(self, t0, half, length, **kw):
        truth = self.sc.burst(t0, half, length, **kw)
        self.truths.append(truth)
        self.windows.append(dict(kind="burst", t0=t0, half=half, length=length, start=truth.start,
                                 first=truth.first, level_db=truth.level_db,
                                 snr_db=truth.snr_db, dgd=truth.dgd, ppm=truth.ppm))

    def noise(self, t0, half, length, level_db):
        self.sc.noise(t0, half, length, level_db=level_db)
        self.sc.grant(t0, half, length)
        self.windows.append(dict(kind="noise", t0=t0, half=half, length=length, level_db=level_db))

    def next_t0(self, half_next, gap=None):
        last = self.windows[-1]
        return self.sc.next_t0(last["t0"], last["half"], last["length"], half_next, gap=gap)

    def end(self):
        last = self.windows[-1]
        return self.sc.end_cycle(last["t0"], last["half"], last["length"])


def estimate_cycles(p, windows, half, length, gap=None):
    gap = p.span_gap if gap is None else gap
    per = (4 * half + 8) // p.spb + 2 + -(-length // p.lanes) + gap
    return trgen.RESET + 2 * (p.pat_words + 1) + 2 * trgen.LEAD + windows * per + p.latency + 64


# cases

def case_throughput(plan, count):
    """grants whose spans are TR_SPAN_GAP beats apart, short bursts of several lengths"""
    p, sc = plan.p, plan.sc
    sc.program()
    t = trgen.first_t0(p, p.w_max)
    for k in range(count):
        half = int(sc.rng.integers(1, p.w_max + 1))
        length = int(sc.rng.integers(p.d, p.d + 3 * p.lanes))
        if k:
            t = plan.next_t0(half)
        plan.burst(t, half, length, snr_db=18)
    return plan.end()


def case_latency(plan, count):
    """W = TR_W_MAX and H = 8 (the reset value), long bursts with a clock offset"""
    p, sc = plan.p, plan.sc
    sc.program()
    half = p.w_max
    t = trgen.first_t0(p, half)
    for k in range(count):
        length = int(sc.rng.integers(8 * p.lanes, 24 * p.lanes))
        if k:
            t = plan.next_t0(half)
        plan.burst(t, half, length, snr_db=16, ppm=float(sc.rng.uniform(-40, 40)),
                   arrival=float(sc.rng.uniform(-half + 0.5, half - 0.5)))
    return plan.end()


def case_level(plan, count, register=None, sweep=False):
    """-12 and 0 dB in turn, or uniform between them"""
    p, sc = plan.p, plan.sc
    sc.program()
    if register is not None:
        sc.write(tm.ADDR_LEVEL, register)
    half = min(p.w_max, 64)
    length = 10 * p.lanes
    t = trgen.first_t0(p, half)
    for k in range(count):
        if k:
            t = plan.next_t0(half, gap=4)
        level = float(sc.rng.uniform(-12, 0)) if sweep else (-12.0, 0.0)[k % 2]
        plan.burst(t, half, length, level_db=level, snr_db=20)
    return plan.end()


def case_detect(plan, count):
    """6 dB bursts at uniform arrival and level, and windows of noise alone, alternating"""
    p, sc = plan.p, plan.sc
    sc.program()
    half = p.w_max
    length = 4 * p.lanes
    t = trgen.first_t0(p, half)
    for k in range(2 * count):
        if k:
            t = plan.next_t0(half)
        level = float(sc.rng.uniform(-12, 0))
        if k % 2:
            plan.noise(t, half, length, level)
        else:
            plan.burst(t, half, length, level_db=level, snr_db=6.0,
                       arrival=float(sc.rng.uniform(-half, half)))
    return plan.end()


def case_accuracy(plan, count, snr_db, dgd_ps=None):
    p, sc = plan.p, plan.sc
    sc.program()
    half = min(p.w_max, 64)
    length = 6 * p.lanes
    t = trgen.first_t0(p, half)
    for k in range(count):
        if k:
            t = plan.next_t0(half)
        draw = sc.ch.draw() if dgd_ps is None else sc.ch.draw(dgd=dgd_ps * 1e-12)
        plan.burst(t, half, length, level_db=float(sc.rng.uniform(-12, 0)), snr_db=snr_db,
                   draw=draw, arrival=float(sc.rng.uniform(-half + 1, half - 1)))
    return plan.end()


def endtoend_length(p, beats):
    return beats * p.lanes if beats else treq.TRAINING + treq.PAYLOAD


def case_endtoend(plan, count, snr_db, ppm, beats):
    """the equalizer's training at the head of each burst, Bursa-TR's pattern its first D symbols;
    the clock offset changes sign from burst to burst"""
    p, sc = plan.p, plan.sc
    sc.program()
    plan.training = np.concatenate([sc.pattern,
                                    trchannel.random_pattern(sc.rng, treq.TRAINING - p.d)])
    head = np.stack(trchannel.nibbles_to_symbols(plan.training))
    half = min(p.w_max, 64)
    length = endtoend_length(p, beats)
    t = trgen.first_t0(p, half)
    for k in range(count):
        if k:
            t = plan.next_t0(half)
        payload = sc.ch.qpsk(length + 4 - treq.TRAINING)
        plan.burst(t, half, length, level_db=float(sc.rng.uniform(-12, 0)), snr_db=snr_db,
                   ppm=ppm if k % 2 == 0 else -ppm, symbols=np.concatenate([head, payload], axis=1),
                   arrival=float(sc.rng.uniform(-half + 1, half - 1)))
    return plan.end()


def write_ideal(plan, out):
    """the ideally timed symbols of every burst and the truth that the output SNR needs"""
    ideal, symbols, theta = [], [], []
    for w, truth in zip(plan.windows, plan.truths):
        length = w["length"]
        ideal.append(treq.ideal(plan.sc.ch.wave, truth, length).astype(np.int16))
        sent = truth.symbols[:, :length]
        symbols.append(np.stack([sent.real, sent.imag], axis=1).astype(np.int8))
        theta.append(truth.theta[:length])
    np.savez(Path(out) / "endtoend.npz", training=plan.training, ideal=np.stack(ideal),
             symbols=np.stack(symbols), theta=np.stack(theta))


SHAPES = {
    "throughput": lambda p, args: (p.w_max, p.d + 3 * p.lanes),
    "latency": lambda p, args: (p.w_max, 24 * p.lanes),
    "level": lambda p, args: (min(p.w_max, 64), 10 * p.lanes),
    "detect": lambda p, args: (p.w_max, 4 * p.lanes),
    "accuracy": lambda p, args: (min(p.w_max, 64), 6 * p.lanes),
    "endtoend": lambda p, args: (min(p.w_max, 64), endtoend_length(p, args.beats)),
}


def generate(args):
    p = trparams.build(args.build)
    windows = args.count * (2 if args.case == "detect" else 1)
    half, length = SHAPES[args.case](p, args)
    size = estimate_cycles(p, windows, half, length, gap=4)
    name = f"targets {args.case} {args.build} {args.snr} {args.dgd}"
    if args.case == "endtoend":
        name += f" {args.ppm} {args.beats}"
    plan = Plan(p, args.seed, name, size)
    if args.case == "accuracy":
        end = case_accuracy(plan, args.count, args.snr, args.dgd)
    elif args.case == "endtoend":
        end = case_endtoend(plan, args.count, args.snr, args.ppm, args.beats)
    elif args.case == "level":
        end = case_level(plan, args.count, args.level, args.sweep)
    else:
        end = globals()[f"case_{args.case}"](plan, args.count)
    stim = plan.sc.finish()
    end = int(end) + 4
    if end > size:
        raise tm.ModelError(f"scenario needs {end} cycles, more than {size}")
    stim.rst_n, stim.valid = stim.rst_n[:end], stim.valid[:end]
    stim.samples = stim.samples[:, :end * p.spb]
    model = tm.write_vectors(stim, args.out)
    if args.case == "endtoend":
        write_ideal(plan, args.out)

    # windows and model results by grant time, which rises through a scenario
    by_t0 = {w["t0"]: dict(w, index=k) for k, w in enumerate(plan.windows)}
    table = []
    for b in model.bursts:
        g = b["grant"]
        w = by_t0.pop(g.start)
        w.update(seq=b["seq"], src=g.src, epoch=b["epoch"], found=bool(b["found"]), m0=b["m0"],
                 phi=[int(v) for v in b["phi"]], level=b["level"], smooth=b["half"],
                 out_cycles=[int(c) for c in b["out_cycles"]], dropped=bool(b.get("dropped")))
        if args.case == "accuracy" and w["kind"] == "burst":
            r = model.eff[:, b["epoch"] * p.spb:].astype(float)
            f = trfloat.burst(p, r, g.start, g.half, g.length, plan.sc.pattern, b["thr"], b["level"],
                              b["half"])
            w["float_found"] = bool(f["found"])
            w["float_error"] = (float(f["m0"] + f["phi"][0] + b["epoch"] * p.lanes - w["start"])
                                if f["found"] else None)
        table.append(w)
    if by_t0:
        raise tm.ModelError(f"{len(by_t0)} windows without a burst in the model")
    info = dict(case=args.case, build=args.build, seed=args.seed, snr_db=args.snr, dgd_ps=args.dgd,
                ppm=args.ppm,
                cycles=stim.cycles, refused=len(model.refused), gaps=int((stim.valid == 0).sum()),
                windows=table)
    (Path(args.out) / "windows.json").write_text(json.dumps(info))
    found = sum(w["found"] for w in table)
    print(f"{args.case} {args.build} seed {args.seed}: {stim.cycles} cycles, {len(table)} windows, "
          f"{found} found in the model, {len(model.refused)} refused")


def main():
    parser = argparse.ArgumentParser(description="Bursa-TR target vectors")
    parser.add_argument("--case", required=True, choices=sorted(SHAPES))
    parser.add_argument("--build", default="prod", choices=sorted(trparams.BUILDS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, required=True, help="bursts, or bursts and noise windows each")
    parser.add_argument("--snr", type=float, default=12.0, help="accuracy, endtoend: Es/N0 in dB")
    parser.add_argument("--ppm", type=float, default=0.0,
                        help="endtoend: sampling clock offset in ppm, its sign alternating")
    parser.add_argument("--beats", type=int, default=None,
                        help="endtoend: burst length in beats, T + 2,048 symbols if absent")
    parser.add_argument("--dgd", type=float, default=None, help="accuracy: DGD in ps, random if absent")
    parser.add_argument("--level", type=int, default=None, help="level: LEVEL written, reset value if absent")
    parser.add_argument("--sweep", action="store_true", help="level: input levels uniform over -12 to 0 dB")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    np.seterr(all="ignore")
    generate(args)


if __name__ == "__main__":
    main()
