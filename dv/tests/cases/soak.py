from refmodel import MARGIN, FragileSchedule, Model, parse_framing
from channel import stream
from scenario import ADDR, COUNTER_NAMES, Scenario, drain_time, legal_n, new_channel, noise_burst, \
    outcome_note, random_word, signal_burst, zero_burst

HOT = 32
THRESHOLDS = [0x0000, 0x0800, 0x0F5C, 0x2000, 0x8000, 0xFFFF]
CLEAR = 9
TABLE_QUIET = 48
SETTINGS_GAP = 24


def output_bound(p, sc):
    # the last output beat so far by the model's bound, at the largest sync offset, since
    # long stalls can hold a burst's output well past the drain time of its own beats
    bursts = parse_framing(p, sc)[0]
    for burst in bursts:
        burst.cfg = {"S": p.s_max}
    Model(p, sc).settle_bounds(bursts)
    return max((burst.settle for burst in bursts), default=0)


def build(p, seed):
    channel = new_channel(seed, "soak")
    rng = channel.rng
    lanes = p.lanes
    word = random_word(rng)
    n_values = legal_n(p, range(p.n_min, p.n_max + 1, p.n_step))
    blocker = p.job_cycles(p.n_max, p.m_max)
    quiet = p.delay_beats + blocker + 64
    phases_before_reset = 6 if p.delay_beats < 256 else 3
    phase_beats = 1500 if p.delay_beats < 256 else 2400

    # last-beat lane counts are dealt from a shuffled deck so that every count comes up
    deck = []

    def last_lanes():
        if not deck:
            deck.extend(int(v) for v in rng.permutation(lanes) + 1)
        return deck.pop()

    def burst_symbols(n):
        beats = int(rng.choice([1, 1, 2, 3, max(1, n // lanes - 1), n // lanes,
                                int(rng.integers(1, 3 * n // lanes + 1))]))
        count = (beats - 1) * lanes + last_lanes()
        kind = rng.choice(["signal"] * 7 + ["noise", "zero", "clipped"])
        if kind == "noise":
            return noise_burst(channel, count)
        if kind == "zero":
            return zero_burst(count)
        freq = float(rng.uniform(-3.7e9, 3.7e9))
        return signal_burst(channel, count, float(rng.uniform(6, 25)), freq, sync_word=word,
                            scale=3.0 if kind == "clipped" else 1.0)[0]

    def new_settings():
        return {"N": int(rng.choice(n_values)), "M": int(rng.integers(1, p.m_max + 1)),
                "thr": int(rng.choice(THRESHOLDS))}

    # each phase starts from an idle block, so its bursts settle apart from the others
    phases = []
    for index in range(phases_before_reset + 2):
        cfg = new_settings()
        items = []
        beats = 0
        while beats < phase_beats:
            item = {"sym": burst_symbols(cfg["N"]), "src": int(rng.integers(0, HOT)),
                    "gap": int(rng.choice([2, 2, 2, 2, 3, int(rng.integers(2, 40))]))}
            roll = rng.random()
            if roll < 0.04:
                # start while open: the next burst truncates this one
                item["tlast"] = False
                item["next_gap"] = 0
            elif roll < 0.07:
                # a start 1 or 2 cycles after this one's start is discarded
                item["sym"] = item["sym"][:, :lanes]
                item["early"] = int(rng.integers(0, 2))
                item["discarded"] = burst_symbols(cfg["N"])
            elif roll < 0.10:
                # an idle cycle inside the burst, and its rest without start
                item["tlast"] = False
                item["rest"] = int(rng.integers(1, 4))
            elif roll < 0.12:
                item["stray"] = int(rng.integers(1, 4))
            if rng.random() < 0.03:
                cfg = new_settings()
                item["settings"] = dict(cfg)
                item["gap"] = max(item["gap"], SETTINGS_GAP)
            items.append(item)
            beats += -(-item["sym"].shape[1] // lanes) + item["gap"]
        phases.append({"cfg": new_settings() if index else cfg, "items": items,
                       "cut": index == phases_before_reset, "quiet_ops": index % 2 == 0,
                       "open": signal_burst(channel, 8 * lanes, 12.0, sync_word=word)[0]})

    def write_settings(sc, cycle, cfg):
        sc.write(cycle, "EST_CFG", cfg["N"] | (cfg["M"] << 16))
        sc.write(cycle, "QUAL_THR", cfg["thr"])

    def traffic(rng, start, end):
        # APB accesses while bursts run; source table entries at or above HOT see no burst,
        # so their values are exact, and counters are read for their timing and PSLVERR only
        ops = []
        cycle = start + int(rng.integers(4, 40))
        while cycle < end:
            roll = rng.random()
            if roll < 0.35:
                entry = int(rng.integers(HOT, 256))
                value = int(rng.integers(0, 1 << 32))
                ops.append((cycle, "W", 0x400 + 4 * entry, value))
                ops.append((cycle, "R", 0x400 + 4 * entry, None))
            elif roll < 0.55:
                ops.append((cycle, "R", 0x400 + 4 * int(rng.integers(HOT, 256)), None))
            elif roll < 0.80:
                ops.append((cycle, "R", ADDR[str(rng.choice(COUNTER_NAMES))], "loose"))
            elif roll < 0.90:
                ops.append((cycle, "R", ADDR[str(rng.choice(["STATUS", "TBL_VALID0"]))], "loose"))
            else:
                ops.append((cycle, "R", ADDR[str(rng.choice(["EST_CFG", "QUAL_THR", "CPE_CFG",
                                                             "SYNC_CFG", "IRQ_EN", "ID"]))], None))
            cycle += int(rng.integers(3, 60))
        return ops

    def emit(sc, ops):
        for cycle, kind, addr, option in ops:
            if kind == "W":
                sc.write(cycle, addr, option)
            else:
                op = sc.read(cycle, addr, allow_x=option == "loose")
                op.loose = option == "loose"

    def run():
        sc = Scenario(p, seed, "soak")
        sc.mode = "overrun"
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.write(sc.now + 2, "IRQ_EN", 0xFF)
        sc.idle(40)
        for number, phase in enumerate(phases):
            # APB traffic and stalls leave the estimator alone, so they may change as bursts move
            rng = stream(seed, f"soak traffic {number}")
            items = phase["items"]

            # quiet block: output settings, the hot part of the table, interrupt clears
            if phase["quiet_ops"]:
                sc.until(output_bound(p, sc) + MARGIN + 1)
                when = sc.now
                sc.write(when, "CPE_CFG", int(rng.integers(p.l_min, p.l_max + 1)))
                sc.write(when, "SYNC_CFG", int(rng.integers(0, 3)) | (int(rng.choice([0x60, 0x80])) << 8))
                if number % 4 == 2:
                    sc.write(when, "CTRL", 2)
                for entry in rng.choice(HOT, HOT // 4, replace=False):
                    sc.write(when, 0x400 + 4 * int(entry), int(rng.integers(0, 1 << 32)))
                sc.read(when, "STATUS")
                sc.write(when, "STATUS", 0xFF)
                sc.read(when, "TBL_VALID0")
                sc.idle(2 * HOT + 40)
            write_settings(sc, sc.now, phase["cfg"])
            sc.idle(24)

            first = sc.now
            settings = []
            next_gap = None
            for key, item in enumerate(items):
                if next_gap is None or "settings" in item:
                    next_gap = item["gap"]
                sc.idle(next_gap + item.get("extra", 0))
                next_gap = item.get("next_gap")
                if "settings" in item:
                    settings.append((sc.now - 16, item["settings"]))
                sc.burst(item["sym"], item["src"], tlast=item.get("tlast", True), tag=(number, key))
                if "early" in item:
                    sc.idle(item["early"])
                    sc.burst(item["discarded"], int(rng.integers(0, HOT)))
                for k in range(item.get("rest", 0)):
                    if k == 0:
                        sc.idle(1)
                    sc.beat(sc.random_beat(), last=int(k == item["rest"] - 1), src=0)
                for k in range(item.get("stray", 0)):
                    sc.beat(sc.random_beat(), last=int(k == item["stray"] - 1), src=int(rng.integers(0, 256)))
                if phase["cut"] and key == len(items) // 2:
                    break
            end = sc.now

            # table accesses may wait, so none goes shortly before a settings write
            ops = [op for op in traffic(rng, first, end - (100 if phase["cut"] else 0))
                   if all(not 0 <= cycle - op[0] <= (TABLE_QUIET if op[2] >= 0x400 else 6)
                          for cycle, _ in settings)]
            for cycle, cfg in settings:
                ops.append((cycle, "W", ADDR["EST_CFG"], cfg["N"] | (cfg["M"] << 16)))
                ops.append((cycle, "W", ADDR["QUAL_THR"], cfg["thr"]))
            emit(sc, sorted(ops, key=lambda op: op[0]))

            # stalls once the phase's first beats reach the output, long ones overrun the buffer
            cycle = first + p.delay_beats
            stop = drain_time(p, end, 3 * p.n_max // lanes, 2)
            while cycle < stop:
                length = int(rng.choice([int(rng.integers(1, 33)), int(rng.integers(33, 4 * p.buf_depth))]))
                if phase["cut"] and cycle + length >= sc.now:
                    break
                sc.stall(cycle, length)
                cycle += length + int(rng.integers(8, 120))
            if phase["cut"]:
                # reset with the last burst still open and output still due
                sc.idle(phase.get("open_gap", 0))
                sc.burst(phase["open"], 1, tlast=False, tag=(number, None))
                sc.reset(4)
                for k in range(3):
                    sc.beat(sc.random_beat(), last=int(k == 2), src=1)
                sc.write_sync_word(sc.now + 2, word)
                sc.write(sc.now + 2, "IRQ_EN", 0xFF)
                sc.idle(40)
                continue
            # the quiet block also waits for the end of the last stall
            sc.until(max(sc.now, stop, cycle))
            sc.idle(quiet)
        sc.end_checks()
        return sc

    for _ in range(200):
        sc = run()
        try:
            model = Model(p, sc).run()
            break
        except FragileSchedule as error:
            keys = sorted((sc.tags[t0] for t0 in error.starts if t0 in sc.tags),
                          key=lambda tag: (tag[0], 10 ** 9 if tag[1] is None else tag[1]))
            if not keys:
                raise
            moved = set()
            for number, key in keys:
                if number in moved:
                    continue
                moved.add(number)
                if key is None:
                    phases[number]["open_gap"] = phases[number].get("open_gap", 0) + CLEAR
                else:
                    item = phases[number]["items"][key]
                    item["extra"] = item.get("extra", 0) + CLEAR
    else:
        raise RuntimeError("soak did not settle")
    for op in sc.apb:
        if getattr(op, "loose", False):
            op.expected = None
    sc.notes.append(outcome_note(model))
    return sc, model
