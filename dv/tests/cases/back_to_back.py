from scenario import new_channel, outcome_note, plan_scenario, random_word, longer_predecessor, signal_burst


def build(p, seed):
    channel = new_channel(seed, "back_to_back")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    plan = []
    src = 0
    for _ in range(40):
        beats = int(rng.integers(2, 3 * p.n_reset // lanes))
        count = beats * lanes - int(rng.integers(1, lanes))
        full, _ = signal_burst(channel, count + 2 * p.job_cycles(p.n_reset, p.m_reset) * lanes, 12.0, sync_word=word)
        src = (src + int(rng.integers(1, 256))) % 256
        plan.append({"sym": full[:, :count], "full": full, "src": src, "gap": 2})

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        sc.end_checks()

    sc, model = plan_scenario(p, seed, "back_to_back", plan, setup, finish, adjust=longer_predecessor(lanes, 9))
    sc.notes.append(outcome_note(model))
    return sc, model
