"""Cycle-by-cycle stimulus and expected outputs for the bcr_tr_interp testbench.

The model follows the Bursa-TR interface specification (Start symbol,
position and gain; Output stream; Records) and the hand-over cycles of the
microarchitecture: the coefficient table is computed here from its
definition, each output beat is interpolated from the three-beat window of
its shift and phase, and it leaves TR_INTERP_PIPE cycles after its last
input beat. Every line of the file is one cycle: the unit's inputs, then the
expected pops, valid, side fields and beat.
"""

import argparse
from pathlib import Path

import numpy as np

SYM_MIN = -512
SYM_MAX = 511
PH = 64
TAPS = 8
TAP_BEFORE = 3
COEF_FRAC = 10
G_FRAC = 12
G_MAX = (1 << 16) - 1
G_UNITY = 1 << G_FRAC
L_MAX = (1 << 16) - 1
INTERP_PIPE = 8
TS_W = 32
SRC_W = 8
SEQ_W = 8
OFF_W = 18
PHI_W = 18
DESC_DEPTH = 4
PHASE_DEPTH = 32


class Build:
    def __init__(self, lanes, d):
        self.lanes = lanes
        self.d = d
        self.spb = 2 * lanes
        self.window = 3 * self.spb
        self.span = 2 * lanes + TAPS - 2
        self.shift_max = self.window - self.span
        self.idx_w = TS_W - (lanes.bit_length() - 1)
        self.e_w = 12 + (d.bit_length() - 1)
        self.met_w = 2 * (12 + 2 + (d.bit_length() - 1))


def round_half_away(value):
    return np.where(value >= 0, np.floor(value + 0.5), -np.floor(-value + 0.5)).astype(np.int64)


def coefficient_table():
    phase = np.arange(PH)[:, None]
    tap = np.arange(TAPS)[None, :]
    x = tap - TAP_BEFORE - phase / PH
    inside = np.abs(x) < TAPS // 2
    ratio = np.where(inside, 1 - (x / (TAPS // 2)) ** 2, 0.0)
    window = np.where(inside, np.i0(5.0 * np.sqrt(ratio)) / np.i0(5.0), 0.0)
    return round_half_away((1 << COEF_FRAC) * np.sinc(x) * window)


COEF = coefficient_table()


def scaled_taps(phase, gain):
    return (COEF[phase] * gain + (1 << (G_FRAC - 1))) >> G_FRAC


def interpolate(window, shift, phase, gain, lanes):
    """Lanes of one output beat from the 3 SPB samples (one component) of its window."""
    cg = scaled_taps(phase, gain)
    index = shift + 2 * np.arange(lanes)[:, None] + np.arange(TAPS)[None, :]
    total = (window[index] * cg[None, :]).sum(axis=1) + (1 << (COEF_FRAC - 1))
    return np.clip(total >> COEF_FRAC, SYM_MIN, SYM_MAX)


def pack(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * position)
    return word


def pack_beat(xi, xq, yi, yq):
    """tr_beat_t or beat_t: x then y above it, each entry {q, i} with i lowest."""
    x = pack([(int(q) & 0x3FF) << 10 | (int(i) & 0x3FF) for i, q in zip(xi, xq)], 20)
    y = pack([(int(q) & 0x3FF) << 10 | (int(i) & 0x3FF) for i, q in zip(yi, yq)], 20)
    return x | (y << (20 * len(xi)))


class Queue:
    """A first-word-fall-through queue as the interpolator sees it."""

    def __init__(self, depth):
        self.depth = depth
        self.entries = []

    def push(self, cycle, fields):
        self.entries.append({"push": cycle, "pop": None, "fields": fields})

    def head(self, cycle):
        for entry in self.entries:
            if entry["pop"] is None or entry["pop"] >= cycle:
                if entry["push"] <= cycle:
                    return entry
                return None
        return None

    def check_depth(self, last_cycle):
        change = np.zeros(last_cycle + 2, dtype=np.int64)
        for entry in self.entries:
            if entry["push"] <= last_cycle:
                change[entry["push"]] += 1
                if entry["pop"] is not None:
                    change[entry["pop"] + 1] -= 1
        held = np.cumsum(change)
        assert held.max(initial=0) <= self.depth, f"queue over {self.depth}"


class Generator:
    def __init__(self, build, args):
        self.b = build
        self.args = args
        self.rng = np.random.default_rng(args.seed)
        self.cycles = []
        self.shifts_seen = set()
        self.phases_seen = set()
        self.sweep_next = 0
        self.bursts = 0
        self.gains_drawn = 0
        self.saturated = 0

    # stream

    def random_beat(self, gain):
        """Samples at a level that the gain leaves mostly inside the output range."""
        spb = self.b.spb
        if self.args.mode == "sat" or (self.args.mode != "unit" and self.rng.random() < 0.1):
            full = self.rng.choice([SYM_MIN, SYM_MAX, SYM_MIN + 1, SYM_MAX - 1], size=(4, spb))
            return full.astype(np.int64)
        amp = int(np.clip(SYM_MAX * G_UNITY / (1.5 * gain), 8, SYM_MAX))
        return self.rng.integers(-amp - 1, amp + 1, size=(4, spb), dtype=np.int64)

    # bursts

    def burst_length(self):
        lanes = self.b.lanes
        if self.args.longest:
            self.args.longest -= 1
            return L_MAX
        kind = self.rng.integers(0, 5)
        if kind == 0:
            return int(self.rng.integers(1, lanes + 1))
        if kind == 1:
            return int(self.rng.integers(lanes + 1, 2 * lanes + 1))
        if kind == 2:
            return lanes * int(self.rng.integers(1, 5))
        return int(self.rng.integers(2 * lanes + 1, self.args.max_beats * lanes + 1))

    def gain(self):
        if self.args.mode == "unit":
            return G_UNITY
        # The largest gain on the unit tap of phase 0 gives the widest scaled tap. The first
        # sweep beat has phase 0.
        if self.args.mode == "sat":
            self.gains_drawn += 1
            if self.gains_drawn == 1 or self.rng.random() < 0.3:
                return G_MAX
            return int(self.rng.integers(G_UNITY, G_MAX + 1))
        if self.rng.random() < 0.1:
            return int(self.rng.choice([G_UNITY // 4, G_MAX]))
        return int(np.clip(round(G_UNITY * 2.0 ** self.rng.uniform(-2, 4)), G_UNITY // 4, G_MAX))

    def entries_by_spec(self, first_out, beats):
        """Shift, phase and drift of every output beat from m0 and the beat phases."""
        b = self.b
        m0 = b.lanes * (first_out - 1) - 3 + int(self.rng.integers(0, b.lanes))
        assert (2 * m0 + 6) // b.spb + 1 == first_out
        phi_first = int(self.rng.integers(-(1 << 15), 1 << 15))
        phi = phi_first
        limit = False
        step = int(self.rng.choice([64, 1024, 8192]))
        entries = []
        for j in range(beats):
            if j > 0:
                phi += int(self.rng.integers(-step, step + 1))
                low, high = phi_first - (1 << 16), phi_first + (1 << 16)
                if phi < low or phi > high:
                    phi = min(max(phi, low), high)
                    limit = True
            pos = 128 * m0 + ((phi + (1 << 8)) >> 9)
            shift = (pos >> 6) - 3 - b.spb * (first_out - 2)
            assert 0 <= shift <= b.shift_max, shift
            entries.append({"shift": shift, "phase": pos % 64, "drift": phi - phi_first,
                            "limit": int(limit), "pos": pos})
        return entries

    def entries_sweep(self, beats):
        """Every shift in turn and a phase that walks through all 64 beside it."""
        entries = []
        for _ in range(beats):
            count = self.sweep_next
            self.sweep_next += 1
            shift = count % (self.b.shift_max + 1)
            phase = 0 if self.args.mode == "unit" else (count * 37 + count // PH) % PH
            drift = int(self.rng.integers(-(1 << 16), (1 << 16) + 1))
            entries.append({"shift": shift, "phase": phase, "drift": drift,
                            "limit": int(self.rng.integers(0, 2))})
        return entries

    def record(self):
        b = self.b
        rng = self.rng
        return {
            "seq": int(rng.integers(0, 1 << SEQ_W)),
            "src": int(rng.integers(0, 1 << SRC_W)),
            "found": int(rng.integers(0, 2)),
            "offset": int(rng.integers(-(1 << (OFF_W - 1)), 1 << (OFF_W - 1))),
            "phase": int(rng.integers(-(1 << 15), 1 << 15)),
            "metric": int(rng.integers(0, 1 << b.met_w)),
            "energy": int(rng.integers(0, 1 << b.e_w)),
        }

    def lead(self):
        """Cycles between a queue entry's push and its use."""
        kind = self.args.lead
        if kind == "mixed":
            kind = self.rng.choice(["latest", "jit", "early"])
        if kind == "latest":
            return 2
        if kind == "jit":
            return 0
        return int(self.rng.integers(2, 9))

    # epochs

    def epoch(self, reset_cycles, fill, base, bursts, cut):
        """Reset, a delay line that fills, then bursts; cut stops it inside the last burst."""
        b = self.b
        start = len(self.cycles)
        use0 = start + reset_cycles + fill
        descs = Queue(DESC_DEPTH)
        phases = Queue(PHASE_DEPTH)
        outputs = {}
        streams = []

        beat = int(self.rng.integers(2, 5))
        plan = []
        for count in range(bursts):
            length = self.burst_length()
            if cut and count == bursts - 1:
                length = int(self.rng.integers(3 * b.lanes, self.args.max_beats * b.lanes + 1))
            beats = -(-length // b.lanes)
            plan.append((beat, length, beats, self.gain()))
            beat += beats + 2 + int(self.rng.integers(0, 2) * self.rng.integers(0, 4))
        stream_beats = beat + 2

        # each burst's window, from two beats ahead of it, at a level for its gain
        level = [G_UNITY] * stream_beats
        for first, _, beats, gain in plan:
            for index in range(first - 2, first + beats):
                level[index] = gain
        for index in range(stream_beats):
            streams.append(self.random_beat(level[index]))

        end = use0 + stream_beats + INTERP_PIPE + 2
        if cut:
            first, _, beats, _ = plan[-1]
            end = use0 + first + int(self.rng.integers(1, beats))

        for first, length, beats, gain in plan:
            # a sweep moves on only by the beats that leave before the cut
            shown = max(0, min(beats, end - INTERP_PIPE - (use0 + first)))
            if self.args.mode == "spec" or (self.args.mode == "reset" and self.rng.random() < 0.5):
                entries = self.entries_by_spec(base + first, beats)
            else:
                entries = self.entries_sweep(beats)
                self.sweep_next -= beats - shown
            rec = self.record()
            rec["gain"] = gain
            lead = self.lead()
            use = use0 + first
            if use >= end:
                break
            self.bursts += 1
            push = max(use - lead, descs.entries[-1]["push"] if descs.entries else 0)
            descs.push(push, {"first_out": (base + first) % (1 << b.idx_w), "len": length, **rec})
            descs.entries[-1]["pop"] = use + beats - 1
            for j, entry in enumerate(entries):
                lead_j = lead if j == 0 else self.lead()
                push = max(use + j - lead_j, phases.entries[-1]["push"] if phases.entries else 0)
                phases.push(push, {**entry, "last": int(j == beats - 1)})
                phases.entries[-1]["pop"] = use + j
                g = first + j
                window = np.concatenate([streams[g - 2], streams[g - 1], streams[g]], axis=1)
                parts = [interpolate(window[part], entry["shift"], entry["phase"], gain, b.lanes)
                         for part in range(4)]
                if "pos" in entry:
                    self.check_positions(streams, base, entry, j, window)
                if self.args.mode == "unit" and entry["phase"] == 0:
                    for part in range(4):
                        expect = window[part][entry["shift"] + 3 + 2 * np.arange(b.lanes)]
                        assert np.array_equal(parts[part], expect)
                if j < shown:
                    self.saturated += sum(int(np.sum(np.abs(p) >= SYM_MAX)) for p in parts)
                    self.shifts_seen.add(entry["shift"])
                    self.phases_seen.add(entry["phase"])
                last = j == beats - 1
                side = {"first": int(j == 0), "last": int(last),
                        "lanes": length - (beats - 1) * b.lanes if last else b.lanes,
                        "src": rec["src"]}
                side["srec"] = dict(rec) if j == 0 else None
                side["erec"] = ({"seq": rec["seq"], "src": rec["src"], "drift": entry["drift"],
                                 "limit": entry["limit"]} if last else None)
                outputs[use + j + INTERP_PIPE] = (parts, side)
                if use + j >= end:
                    break

        # what a reset at the epoch's end leaves of the bursts
        for entry in descs.entries + phases.entries:
            if entry["pop"] is not None and entry["pop"] >= end:
                entry["pop"] = None
        descs.check_depth(end - 1)
        phases.check_depth(end - 1)

        for cycle in range(start, end):
            row = {"rst_n": int(cycle >= start + reset_cycles)}
            offset = cycle - use0
            if 0 <= offset < len(streams):
                row["dl_valid"] = 1
                row["dl_idx"] = (base + offset) % (1 << b.idx_w)
                row["dl_beat"] = streams[offset]
            else:
                row["dl_valid"] = 0
                row["dl_idx"] = int(self.rng.integers(0, 1 << b.idx_w))
                row["dl_beat"] = self.rng.integers(SYM_MIN, SYM_MAX + 1, size=(4, b.spb))
            live = row["rst_n"] == 1
            head = descs.head(cycle) if live else None
            row["desc"] = head["fields"] if head else None
            row["desc_pop"] = int(head is not None and head["pop"] == cycle)
            head = phases.head(cycle) if live else None
            row["phase"] = head["fields"] if head else None
            row["phase_pop"] = int(head is not None and head["pop"] == cycle)
            row["out"] = outputs.get(cycle) if cycle < end else None
            self.cycles.append(row)

    def check_positions(self, streams, base, entry, j, window):
        """The window sample of each tap is the sample the position gives."""
        b = self.b
        for lane in (0, b.lanes - 1):
            for tap in (0, TAPS - 1):
                k = j * b.lanes + lane
                sample = (entry["pos"] >> 6) - 3 + 2 * k + tap
                beat, index = divmod(sample, b.spb)
                assert np.array_equal(window[:, entry["shift"] + 2 * lane + tap],
                                      streams[beat - base][:, index])


def write(gen, path):
    b = gen.b
    rng = gen.rng
    lines = [f"{b.lanes} {b.d} {len(gen.cycles)}"]
    for row in gen.cycles:
        desc = row["desc"]
        if desc is None:
            desc_valid = 0
            desc = {"first_out": int(rng.integers(0, 1 << b.idx_w)),
                    "len": int(rng.integers(0, 1 << 16)), **gen.record(),
                    "gain": int(rng.integers(0, 1 << 16))}
        else:
            desc_valid = 1
        phase = row["phase"]
        if phase is None:
            phase_valid = 0
            phase = {"shift": int(rng.integers(0, b.shift_max + 1)), "phase": int(rng.integers(0, PH)),
                     "drift": int(rng.integers(-(1 << 17), 1 << 17)), "limit": int(rng.integers(0, 2)),
                     "last": int(rng.integers(0, 2))}
        else:
            phase_valid = 1
        beat = row["dl_beat"]
        fields = [row["rst_n"], row["dl_valid"], row["dl_idx"], desc_valid, desc["first_out"],
                  desc["len"], desc["seq"], desc["src"], desc["found"], desc["offset"],
                  desc["phase"], desc["metric"], desc["energy"], desc["gain"], phase_valid,
                  phase["shift"], phase["phase"], phase["drift"], phase["limit"], phase["last"]]
        stim = " ".join(str(v) for v in fields)
        stim += f" {pack_beat(*beat):x}"

        out = row["out"]
        if out is None:
            expect = [row["phase_pop"], row["desc_pop"], 0] + [0] * 16
            beat_word = 0
        else:
            parts, side = out
            srec = side["srec"] or {k: 0 for k in ("seq", "src", "found", "offset", "phase",
                                                   "metric", "energy", "gain")}
            erec = side["erec"] or {"seq": 0, "src": 0, "drift": 0, "limit": 0}
            expect = [row["phase_pop"], row["desc_pop"], 1, side["first"], side["last"],
                      side["lanes"], side["src"], srec["seq"], srec["src"], srec["found"],
                      srec["offset"], srec["phase"], srec["metric"], srec["energy"],
                      srec["gain"], erec["seq"], erec["src"], erec["drift"], erec["limit"]]
            beat_word = pack_beat(*parts)
        lines.append(stim + " " + " ".join(str(v) for v in expect) + f" {beat_word:x}")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("unit", "sweep", "spec", "sat", "reset"))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--d", type=int, default=128)
    parser.add_argument("--bursts", type=int, default=12)
    parser.add_argument("--epochs", type=int, default=1)
    parser.add_argument("--max-beats", type=int, default=8)
    parser.add_argument("--longest", type=int, default=0,
                        help="bursts at the longest length first")
    parser.add_argument("--lead", choices=("latest", "jit", "early", "mixed"), default="mixed")
    parser.add_argument("--base", choices=("zero", "random", "wrap"), default="zero")
    parser.add_argument("--need-all-shifts", action="store_true")
    parser.add_argument("--need-all-phases", action="store_true")
    args = parser.parse_args()

    build = Build(args.lanes, args.d)
    gen = Generator(build, args)
    for number in range(args.epochs):
        # the first stream after a reset starts at beat 0; a first base far from it checks the
        # index compare where it wraps
        base = 0
        if number == 0 and args.base == "wrap":
            base = (1 << build.idx_w) - int(gen.rng.integers(1, 8 * args.max_beats))
        elif number == 0 and args.base == "random":
            base = int(gen.rng.integers(0, 1 << build.idx_w))
        cut = number < args.epochs - 1
        gen.epoch(int(gen.rng.integers(1, 4)), int(gen.rng.integers(0, 5)), base, args.bursts, cut)

    if args.need_all_shifts:
        missing = set(range(build.shift_max + 1)) - gen.shifts_seen
        assert not missing, f"shifts not reached: {sorted(missing)[:8]}"
    if args.need_all_phases:
        missing = set(range(PH)) - gen.phases_seen
        assert not missing, f"phases not reached: {sorted(missing)[:8]}"
    if args.mode == "sat":
        assert gen.saturated > 0
    write(gen, args.out)
    print(f"{len(gen.cycles)} cycles, {gen.bursts} bursts, {len(gen.shifts_seen)} shifts, "
          f"{len(gen.phases_seen)} phases, {gen.saturated} saturated outputs")


if __name__ == "__main__":
    main()
