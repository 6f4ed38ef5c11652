from scenario import COUNTER_NAMES, drain_time, new_channel, noise_burst, plan_scenario, random_word, \
    signal_burst, zero_burst


def build(p, seed):
    channel = new_channel(seed, "counters_irq")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    n, m = p.n_reset, p.m_reset
    spacing = p.job_cycles(n, m) + 16

    def good(src, gap=spacing):
        return {"sym": signal_burst(channel, n + lanes, 12.0, sync_word=word)[0], "src": src, "gap": gap}

    # events of every kind that the output timing does not decide
    events = [
        good(1, 0),
        {"stray": 3, "gap": 4},
        {"sym": signal_burst(channel, n, 12.0, sync_word=word)[0], "src": 2, "gap": spacing, "tlast": False},
        {"gap": 1, "stray": 2},
        {"sym": noise_burst(channel, n), "src": 1, "gap": spacing},
        {"sym": noise_burst(channel, n), "src": 99, "gap": spacing},
        {"sym": zero_burst(n), "src": 3, "gap": spacing},
        {"sym": signal_burst(channel, p.n_min - lanes // 2, 12.0, sync_word=word)[0], "src": 1, "gap": spacing},
        {"sym": signal_burst(channel, n, 12.0, sync_word=random_word(rng))[0], "src": 4, "gap": spacing},
        {"sym": signal_burst(channel, n, 12.0, freq=0.0)[0], "src": 5, "gap": spacing},
        good(6, spacing),
        good(7, 12),
        good(8, 12),
    ]
    tail = [good(9 + k, spacing) for k in range(3)]
    plan = events + [{"gap": 1}] + tail + [{"gap": 1, "stray": 1}]

    def setup(sc):
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)

    def finish(sc):
        split = max(t0 for t0, key in sc.tags.items() if key < len(events))
        quiet = drain_time(p, split, n // lanes + 1)
        cycle = quiet

        def op(fn, *args, **kw):
            nonlocal cycle
            fn(cycle, *args, **kw)
            cycle += 2
        for name in COUNTER_NAMES:
            op(sc.read, name)
        op(sc.read, "STATUS")
        op(sc.write, "IRQ_EN", 0x12)
        op(sc.read, "IRQ_EN")
        op(sc.write, "STATUS", 0x0F)
        op(sc.read, "STATUS")
        op(sc.write, "STATUS", 0x00)
        op(sc.read, "STATUS")
        if cycle + 16 > min(t for t in sc.tags if t > split):
            raise RuntimeError("counters_irq: reads run into the second phase")
        sc.end_checks()
        sc.write(None, "CTRL", 0x1)
        sc.read_counters()
        sc.read(None, "STATUS")
        sc.write(None, "STATUS", 0xFF)
        sc.read(None, "STATUS")
        sc.write(None, "IRQ_EN", 0x00)
        sc.read(None, "IRQ_EN")

    # the second phase starts after the first phase's reads
    plan[len(events)]["gap"] = p.delay_beats + 3 * spacing + 200
    sc, model = plan_scenario(p, seed, "counters_irq", plan, setup, finish)
    return sc, model
