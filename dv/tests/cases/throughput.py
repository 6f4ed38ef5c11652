from scenario import new_channel, outcome_note, plan_scenario, random_word, longer_predecessor, signal_burst


def build(p, seed):
    channel = new_channel(seed, "throughput")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    job = p.job_cycles(p.n_reset, p.m_reset)
    window_beats = p.n_reset // lanes
    plan = []

    # every phase runs bursts two idle cycles apart with tready high; trains of
    # estimated windows closer than 17 cycles would put a busy decision within
    # 8 cycles of its boundary, so windows that contend are 4 N long or more
    short = max(1, (p.n_min - 1) // lanes)
    lengths = [job + 2, job + 9, 2 * job, window_beats * 4, short, 1]
    for phase, beats in enumerate(lengths):
        for k in range(10 if beats < job else 5):
            if beats == window_beats * 4:
                beats = int(rng.integers(window_beats * 3, window_beats * 5))
            count = max(1, beats * lanes - (int(rng.integers(0, lanes)) if k % 3 == 2 else 0))
            full, _ = signal_burst(channel, count + 2 * p.job_cycles(p.n_reset, p.m_reset) * lanes, 12.0, sync_word=word)
            gap = p.delay_beats + job if k == 0 and phase else 2
            plan.append({"sym": full[:, :count], "full": full, "src": int(rng.integers(0, 256)), "gap": gap})

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        sc.end_checks()

    sc, model = plan_scenario(p, seed, "throughput", plan, setup, finish, adjust=longer_predecessor(lanes, 9))
    sc.notes.append(outcome_note(model))
    return sc, model
