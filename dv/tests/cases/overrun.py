from scenario import drain_time, new_channel, outcome_note, plan_scenario, random_word, signal_burst


def build(p, seed):
    channel = new_channel(seed, "overrun")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    plan = []
    for _ in range(60):
        beats = int(rng.integers(1, 3 * p.buf_depth // 2)) if rng.random() < 0.3 else int(rng.integers(1, 12))
        count = beats * lanes - int(rng.integers(0, lanes))
        sym, _ = signal_burst(channel, count, 12.0, sync_word=word)
        plan.append({"sym": sym, "src": int(rng.integers(0, 256)), "gap": int(rng.integers(2, 40))})

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        sc.mode = "overrun"
        first, last = min(sc.tags), max(sc.tags)
        cycle = first + p.delay_beats
        end = drain_time(p, last, 3 * p.buf_depth // 2)
        while cycle < end:
            length = int(sc.rng.integers(p.buf_depth, 6 * p.buf_depth))
            sc.stall(cycle, length)
            cycle += length + int(sc.rng.integers(4, 3 * p.buf_depth))
        sc.until(end)
        sc.end_checks()

    sc, model = plan_scenario(p, seed, "overrun", plan, setup, finish)
    sc.notes.append(outcome_note(model))
    return sc, model
