from scenario import Scenario, new_channel, noise_burst, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "short_noise")
    channel = new_channel(seed, "short_noise")
    word = random_word(sc.rng)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)
    n, m = p.n_reset, p.m_reset
    job = p.job_cycles(n, m)

    # sources 0 to 3 get a stored estimate, 4 to 7 have none
    for src in range(4):
        sym, _ = signal_burst(channel, n, 12.0, sync_word=word)
        start = sc.burst(sym, src=src)
        sc.until(start + job + 16)
    for _ in range(40):
        count = int(sc.rng.integers(40, 256))
        start = sc.burst(noise_burst(channel, count), src=int(sc.rng.integers(0, 8)))
        sc.idle(int(sc.rng.integers(2, 12)))
    sc.end_checks()
    return sc
