from scenario import Scenario, drain_time, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "cpe_window")
    channel = new_channel(seed, "cpe_window")
    word = random_word(sc.rng)
    n, m = p.n_reset, p.m_reset
    quiet = p.delay_beats + 32 + 16
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    # the window half-width at both ends of its range and next to them
    start = None
    for width in (p.l_min, p.l_max, p.l_min + 1, p.l_max - 1):
        sc.idle(quiet)
        sc.write(sc.now, "CPE_CFG", width)
        sc.idle(24)
        for snr in (6.0, 10.0, 16.0):
            count = n + int(sc.rng.integers(0, 8 * p.lanes))
            sym, _ = signal_burst(channel, count, snr, sync_word=word)
            start = sc.burst(sym, src=int(sc.rng.integers(0, 256)))
            sc.until(start + max(p.job_cycles(n, m), -(-count // p.lanes)) + 16)
    sc.until(drain_time(p, start, -(-count // p.lanes)))
    sc.read(sc.now, "CPE_CFG")
    sc.end_checks()
    return sc
