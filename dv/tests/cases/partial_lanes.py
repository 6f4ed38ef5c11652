from scenario import Scenario, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "partial_lanes")
    channel = new_channel(seed, "partial_lanes")
    word = random_word(sc.rng)
    lanes = p.lanes
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)
    top = (1 << p.lane_cnt_w) - 1

    # every lane count, then the encodings that mean a full beat
    fields = [(k, k) for k in range(1, lanes + 1)] + [(lanes, 0), (lanes, lanes + 1), (lanes, top)]
    order = sc.rng.permutation(len(fields))
    for index in order:
        valid, field = fields[index]
        beats = int(sc.rng.integers(1, 4))
        sym, _ = signal_burst(channel, (beats - 1) * lanes + valid, 12.0, sync_word=word)
        sc.burst(sym, src=int(sc.rng.integers(0, 256)), lanes_field=field)
        sc.idle(int(sc.rng.integers(2, 6)))

    # estimated bursts with a partial last beat inside the window
    n, m = p.n_reset, p.m_reset
    for _ in range(4):
        count = n - int(sc.rng.integers(1, lanes))
        sym, _ = signal_burst(channel, count, 12.0, sync_word=word)
        start = sc.burst(sym, src=int(sc.rng.integers(0, 256)))
        sc.until(start + p.job_cycles(n, m) + 16)
    sc.end_checks()
    return sc
