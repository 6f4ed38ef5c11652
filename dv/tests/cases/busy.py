from scenario import legal_m, legal_n, new_channel, outcome_note, plan_scenario, random_word, signal_burst


def build(p, seed):
    channel = new_channel(seed, "busy")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    plan = []

    def sig(count):
        return signal_burst(channel, count, 12.0, sync_word=word)[0]

    def phase(n, m, trains, sizes, gaps):
        plan.append({"writes": [("EST_CFG", n | (m << 16))], "gap": p.delay_beats + 2 * p.job_cycles(n, m)})
        for _ in range(trains):
            for k in range(len(sizes)):
                count = sizes[k] if sizes[k] > 0 else int(rng.integers(p.n_min, n + 1))
                plan.append({"sym": sig(count), "src": int(rng.integers(0, 256)),
                             "gap": int(rng.integers(*gaps))})
            plan[-len(sizes)]["gap"] += p.delay_beats + p.job_cycles(n, m)

    n_mid = legal_n(p, [512])[0] if legal_n(p, [512]) else p.n_max
    m_top = (legal_m(p, [16]) or [p.m_max])[-1]
    # windows that arrive faster than jobs: the second slot, then busy
    phase(n_mid, m_top, 3, [n_mid] * 5, (2, 24))
    # long jobs: a queued job misses its deadline
    phase(p.n_max, m_top, 3, [p.n_max] * 3, (2, 30))
    # short passes at N_MIN
    phase(p.n_min, m_top, 3, [p.n_min] * 6, (2, 12))
    # one short window between long bursts costs no estimate
    long_burst = max(n_mid, p.job_cycles(n_mid, m_top) * lanes + lanes)
    phase(n_mid, m_top, 3, [long_burst, p.n_min, long_burst, lanes * 2, long_burst], (2, 3))
    # fewer lags, shorter jobs
    for m in legal_m(p, [4, 8]):
        phase(n_mid, m, 2, [0] * 6, (2, 20))

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        sc.end_checks()

    sc, model = plan_scenario(p, seed, "busy", plan, setup, finish)
    sc.notes.append(outcome_note(model))
    return sc, model
