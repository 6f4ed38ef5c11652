from scenario import legal_m, legal_n, new_channel, outcome_note, plan_scenario, random_word, signal_burst


def build(p, seed):
    channel = new_channel(seed, "cfg_traffic")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    n_values = legal_n(p, [256, 320, 448, 512, 768, 1024])
    m_values = legal_m(p, [1, 2, 3, 5, 8, 16, p.m_max])
    cfg = {"N": p.n_reset, "M": p.m_reset, "S": 0, "word": word}
    # output settings are taken as the first beat reaches the CPE and sync units,
    # so their writes wait until no burst is that close
    out_quiet = p.delay_beats + 32 + 16
    plan = []

    def burst_item(gap):
        low = max(cfg["N"], p.sync_span * (cfg["S"] + 1))
        count = int(rng.integers(low, low + 6 * lanes))
        sym, _ = signal_burst(channel, count, float(rng.uniform(7, 16)), sync_word=cfg["word"],
                              sync_offset=cfg["S"])
        return {"sym": sym, "src": int(rng.integers(0, 256)), "gap": gap}

    def spacing():
        return p.job_cycles(cfg["N"], cfg["M"]) + 16

    for _ in range(24):
        writes = []
        out_write = False
        choice = rng.integers(0, 6)
        if choice == 0:
            cfg["N"] = int(rng.choice(n_values))
            cfg["M"] = int(rng.choice(m_values))
            writes.append(("EST_CFG", cfg["N"] | (cfg["M"] << 16)))
        elif choice == 1:
            writes.append(("QUAL_THR", int(rng.choice([0, 0x0F5C, 0x4000, 0xC000, 0xFFFF]))))
        elif choice == 2:
            writes.append(("CPE_CFG", int(rng.choice([4, 5, 8, 12, 16]))))
            out_write = True
        elif choice == 3:
            cfg["S"] = int(rng.choice([0, 1, 2, 5]))
            writes.append(("SYNC_CFG", cfg["S"] | (int(rng.choice([0, 0x40, 0x80, 0xC0, 0xFF])) << 8)))
            out_write = True
        elif choice == 4:
            cfg["word"] = random_word(rng)
            writes += [(f"SYNC_WORD{k}", (cfg["word"] >> (32 * k)) & 0xFFFFFFFF) for k in range(4)]
            out_write = True
        else:
            cfg["N"] = int(rng.choice(n_values))
            writes.append(("EST_CFG", cfg["N"] | (cfg["M"] << 16)))
            writes.append(("QUAL_THR", int(rng.choice([0x0800, 0x0F5C, 0x2000]))))
        item = {"writes": writes, "pre": out_quiet if out_write else 16, "settle": 24}
        plan.append(item)
        for k in range(int(rng.integers(2, 5))):
            plan.append(burst_item(0 if k == 0 else spacing()))

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        sc.end_checks()
        for name in ("EST_CFG", "QUAL_THR", "CPE_CFG", "SYNC_CFG", "SYNC_WORD0", "SYNC_WORD3"):
            sc.read(None, name)

    sc, model = plan_scenario(p, seed, "cfg_traffic", plan, setup, finish)
    sc.notes.append(outcome_note(model))
    return sc, model
