from scenario import drain_time, new_channel, random_word, signal_burst


def build(p, seed):
    from scenario import Scenario
    sc = Scenario(p, seed, "drop_first")
    channel = new_channel(seed, "drop_first")
    word = random_word(sc.rng)
    lanes = p.lanes
    depth = p.buf_depth
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    # the first burst fills the buffer while tready is low; the second arrives at
    # a full buffer and loses its first beats, and tready returns in the middle of
    # it, later than any output latency the specification allows
    fill_beats = depth + depth // 4
    second_beats = 2 * depth
    first = sc.burst(signal_burst(channel, fill_beats * lanes, 12.0, sync_word=word)[0], src=10)
    sc.idle(2)
    second = sc.burst(signal_burst(channel, second_beats * lanes - lanes // 3, 12.0, sync_word=word)[0], src=11)
    hold_end = second + p.delay_beats + p.sync_span // lanes + 48 + 16
    sc.stall(first + p.delay_beats - 8, hold_end - (first + p.delay_beats - 8))
    sc.notes.append(f"tready low from {first + p.delay_beats - 8} to {hold_end - 1}; "
                    f"burst seq 1 loses its first beats and keeps its last {second + second_beats - hold_end + p.delay_beats} or more")

    # later bursts flow once the buffer has drained
    sc.until(hold_end + 2 * depth)
    for k in range(4):
        count = int(sc.rng.integers(p.n_reset, p.n_reset + 8 * lanes))
        start = sc.burst(signal_burst(channel, count, 12.0, sync_word=word)[0], src=12 + k)
        sc.until(start + p.job_cycles(p.n_reset, p.m_reset) + 16)
    sc.until(drain_time(p, start, -(-count // lanes)))
    sc.mode = "overrun"
    sc.end_checks()
    return sc
