from scenario import Scenario, drain_time, new_channel, random_word, signal_burst

LENGTHS = [1, 2, 8, 15, 16, 17, 24, 31, 32, 1, 16, 32]
BEATS = 120


def build(p, seed):
    sc = Scenario(p, seed, "stall_lengths")
    channel = new_channel(seed, "stall_lengths")
    word = random_word(sc.rng)
    lanes = p.lanes
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    # each stall starts after the burst's first beat must have left and well before its last,
    # so o_m_tvalid is high when tready falls. The backlog drains in the gap before the next
    # burst.
    first_out = p.delay_beats + p.sync_wait + 48
    last = None
    for length in LENGTHS:
        sym, _ = signal_burst(channel, BEATS * lanes - int(sc.rng.integers(0, lanes)), 12.0,
                              sync_word=word)
        start = sc.burst(sym, src=int(sc.rng.integers(0, 256)))
        sc.stall(start + first_out + 16, length)
        sc.idle(length + 16)
        last = start
    sc.until(drain_time(p, last, BEATS))
    sc.end_checks()
    return sc
