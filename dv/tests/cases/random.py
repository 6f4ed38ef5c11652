from scenario import drain_time, legal_m, legal_n, new_channel, noise_burst, outcome_note, plan_scenario, \
    random_word, signal_burst, zero_burst


def build(p, seed):
    channel = new_channel(seed, "random")
    rng = channel.rng
    lanes = p.lanes
    word = random_word(rng)
    cfg = {"N": p.n_reset, "M": p.m_reset, "S": 0, "word": word}
    n_values = legal_n(p, [256, 384, 512, 640, 1024])
    m_values = legal_m(p, [1, 2, 4, 7, 8, 16, p.m_max])
    out_quiet = p.delay_beats + 32 + 16
    plan = []

    def burst_symbols():
        kind = rng.choice(["signal"] * 6 + ["noise", "zero", "clipped", "edge"])
        top = max(2, 3 * cfg["N"] // lanes)
        count = int(rng.integers(1, top)) * lanes - int(rng.integers(0, lanes))
        count = max(1, count)
        if kind == "noise":
            return noise_burst(channel, count)
        if kind == "zero":
            return zero_burst(count)
        snr = float(rng.uniform(4, 25))
        freq = float(rng.uniform(-3.5e9, 3.5e9))
        scale = 3.0 if kind == "clipped" else 1.0
        if kind == "edge":
            freq = float(rng.choice([-1, 1]) * p.baud / 8 * rng.uniform(0.97, 1.03))
        return signal_burst(channel, count, snr, freq, sync_word=cfg["word"], sync_offset=cfg["S"],
                            scale=scale)[0]

    for _ in range(90):
        roll = rng.random()
        if roll < 0.06:
            cfg["N"], cfg["M"] = int(rng.choice(n_values)), int(rng.choice(m_values))
            writes = [("EST_CFG", cfg["N"] | (cfg["M"] << 16)),
                      ("QUAL_THR", int(rng.choice([0x0800, 0x0F5C, 0x1800])))]
            plan.append({"writes": writes})
        elif roll < 0.10:
            cfg["S"] = int(rng.integers(0, 3))
            cfg["word"] = random_word(rng)
            writes = [(f"SYNC_WORD{k}", (cfg["word"] >> (32 * k)) & 0xFFFFFFFF) for k in range(4)]
            writes += [("SYNC_CFG", cfg["S"] | (int(rng.choice([0x60, 0x80, 0xA0])) << 8)),
                       ("CPE_CFG", int(rng.integers(p.l_min, p.l_max + 1)))]
            plan.append({"writes": writes, "pre": out_quiet})
        elif roll < 0.14:
            plan.append({"stray": int(rng.integers(1, 4)), "gap": int(rng.integers(1, 8))})
        item = {"sym": burst_symbols(), "src": int(rng.integers(0, 12)),
                "gap": int(rng.choice([2, 2, 3, int(rng.integers(2, 80))]))}
        if rng.random() < 0.08:
            item["tlast"] = False
        plan.append(item)
    longest = max(-(-item["sym"].shape[1] // lanes) for item in plan if "sym" in item)

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        first, last = min(sc.tags), max(sc.tags)
        cycle = first + p.delay_beats
        end = drain_time(p, last, longest, 2)
        while cycle < end:
            if sc.rng.random() < 0.5:
                length = int(sc.rng.integers(1, 33))
                sc.stall(cycle, length)
                cycle += length * (longest + 2) // 2 + length + 40
            else:
                cycle += int(sc.rng.integers(20, 200))
        sc.until(end)
        sc.end_checks()

    sc, model = plan_scenario(p, seed, "random", plan, setup, finish)
    sc.notes.append(outcome_note(model))
    return sc, model
