from scenario import Scenario, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "edge_offset")
    channel = new_channel(seed, "edge_offset")
    word = random_word(sc.rng)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)
    n, m = p.n_reset, p.m_reset

    # lag 1 of the fourth power wraps at baud / 8
    edge = p.baud / 8
    fractions = [0.90, 0.95, 0.98, 0.99, 0.995, 0.999, 1.0, 1.001, 1.005, 1.01, 1.02, 1.05, 1.2]
    offsets = [sign * f * edge for f in fractions for sign in (1, -1)]
    offsets += [0.0, edge / 2, -edge / 2, edge / 4, 2 * edge, 4 * edge - p.baud / 4096]
    for offset in offsets:
        for snr in (12.0, 25.0):
            count = n + int(sc.rng.integers(0, 4 * p.lanes))
            sym, _ = signal_burst(channel, count, snr, offset, sync_word=word)
            start = sc.burst(sym, src=int(sc.rng.integers(0, 256)))
            sc.until(start + max(p.job_cycles(n, m), -(-count // p.lanes)) + 16)
    sc.end_checks()
    return sc
