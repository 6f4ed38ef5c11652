from scenario import Scenario, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "smoke")
    channel = new_channel(seed, "smoke")
    word = random_word(sc.rng)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    job = p.job_cycles(p.n_reset, p.m_reset)
    for index in range(6):
        count = int(sc.rng.integers(p.n_reset, p.n_reset + 12 * p.lanes))
        sym, _ = signal_burst(channel, count, 12.0, sync_word=word)
        start = sc.burst(sym, src=index + 1)
        sc.until(start + max(job + 24, -(-count // p.lanes) + 3))
    sc.end_checks()
    return sc
