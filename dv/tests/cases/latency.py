from scenario import Scenario, new_channel, random_word, signal_burst

N = 512
M = 16
LIMIT = 80


def build(p, seed):
    if p.n_max < N or p.m_max < M:
        raise SystemExit("latency needs N_MAX >= 512 and M_MAX >= 16")
    # the figure is the production build's; other lane counts keep only the deadline
    limit = LIMIT if p.lanes == 64 else -1
    sc = Scenario(p, seed, "latency")
    channel = new_channel(seed, "latency")
    word = random_word(sc.rng)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    if (p.n_reset, p.m_reset) != (N, M):
        sc.write(sc.now + 10, "EST_CFG", N | (M << 16))
    sc.idle(40)

    # every burst finds the estimator idle: the last job and both solver contexts are done
    quiet = p.job_cycles(N, M) + 48
    for _ in range(24):
        count = N + int(sc.rng.integers(0, 24 * p.lanes))
        sym, _ = signal_burst(channel, count, float(sc.rng.uniform(6, 20)), sync_word=word)
        start = sc.burst(sym, src=int(sc.rng.integers(0, 256)), latency=limit)
        sc.until(start + max(quiet, -(-count // p.lanes) + quiet - p.job_cycles(N, M)))
    sc.end_checks()
    return sc
