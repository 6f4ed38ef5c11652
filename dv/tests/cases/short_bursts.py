from scenario import Scenario, legal_m, legal_n, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "short_bursts")
    channel = new_channel(seed, "short_bursts")
    word = random_word(sc.rng)
    lanes = p.lanes
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    settings = [(n, m) for n in legal_n(p, [256, 512, 640, p.n_max]) for m in legal_m(p, [1, 3, 16, p.m_max])]
    picked = [settings[k] for k in sc.rng.choice(len(settings), min(6, len(settings)), replace=False)]
    if (p.n_reset, p.m_reset) not in picked:
        picked.insert(0, (p.n_reset, p.m_reset))
    for n, m in picked:
        sc.write(sc.now, "EST_CFG", n | (m << 16))
        sc.idle(24)
        counts = {1, lanes - 1, p.n_min - 1, p.n_min, p.n_min + 1, n - 1, n, n + 1, n + lanes // 2,
                  int(sc.rng.integers(p.n_min, n + 1)), int(sc.rng.integers(2, p.n_min))}
        for count in sorted(counts):
            sym, _ = signal_burst(channel, count, 14.0, sync_word=word)
            start = sc.burst(sym, src=int(sc.rng.integers(0, 4)))
            sc.until(start + max(p.job_cycles(n, m), -(-count // lanes)) + 20)
    sc.end_checks()
    return sc
