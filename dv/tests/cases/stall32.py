from scenario import drain_time, new_channel, outcome_note, plan_scenario, random_word, longer_predecessor, \
    signal_burst

OFFSET = 15


def build(p, seed):
    channel = new_channel(seed, "stall32")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    word_end = (OFFSET + 1) * p.sync_span
    plan = []
    for _ in range(30):
        count = int(rng.integers(word_end, word_end + 8 * lanes)) - int(rng.integers(0, lanes))
        count = max(word_end, count)
        full, _ = signal_burst(channel, count + 2 * p.job_cycles(p.n_reset, p.m_reset) * lanes, 12.0, sync_word=word, sync_offset=OFFSET)
        plan.append({"sym": full[:, :count], "full": full, "src": int(rng.integers(0, 256)), "gap": 2})
    longest = max(-(-item["full"].shape[1] // lanes) for item in plan)

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.write(sc.now + 2, "SYNC_CFG", OFFSET | (p.sync_thr_reset << 8))
        sc.idle(40)

    def finish(sc):
        # a stall of s cycles leaves s beats that drain two per burst period
        first, last = min(sc.tags), max(sc.tags)
        cycle = first + p.delay_beats + 20
        end = drain_time(p, last, longest, OFFSET)
        stall_rng = sc.rng
        while cycle < end:
            length = int(stall_rng.integers(1, 33)) if stall_rng.random() > 0.3 else 32
            sc.stall(cycle, length)
            cycle += length + length * (longest + 2) + 40
        sc.until(end)
        sc.end_checks()

    sc, model = plan_scenario(p, seed, "stall32", plan, setup, finish, adjust=longer_predecessor(lanes, 9))
    sc.notes.append(outcome_note(model))
    return sc, model
