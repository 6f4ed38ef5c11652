from scenario import Scenario, drain_time, new_channel, noise_burst, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "irq_sources")
    channel = new_channel(seed, "irq_sources")
    word = random_word(sc.rng)
    lanes = p.lanes
    n = p.n_reset
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.write(sc.now + 2, "IRQ_EN", 0xFF)
    sc.idle(40)

    # each event raises its STATUS bits, which are read with every enable set and then cleared
    def report(start, beats):
        quiet = drain_time(p, start, beats)
        sc.read(quiet, "STATUS")
        sc.write(quiet + 2, "STATUS", 0xFF)
        sc.read(quiet + 4, "STATUS")
        sc.until(quiet + 24)

    start = sc.burst(signal_burst(channel, n, 14.0, sync_word=word)[0], src=1)
    report(start, n // lanes)

    # framing: a beat with no open burst
    start = sc.beat(sc.random_beat(), last=1, src=2)
    report(start, 1)

    # truncated: an idle cycle after the window is complete
    count = n + 2 * lanes
    start = sc.burst(signal_burst(channel, count, 14.0, sync_word=word)[0], src=3, tlast=False)
    sc.idle(1)
    report(start, count // lanes)

    # fallback, sync absent and slips from noise
    start = sc.burst(noise_burst(channel, n), src=4)
    report(start, n // lanes)

    # sync absent alone: a good burst that carries another word
    start = sc.burst(signal_burst(channel, n, 14.0, sync_word=random_word(sc.rng))[0], src=5)
    report(start, n // lanes)

    # fallback alone: a short burst from a source with a stored estimate
    start = sc.burst(signal_burst(channel, p.n_min - lanes, 14.0, sync_word=word)[0], src=1)
    report(start, p.n_min // lanes)

    sc.end_checks()
    return sc
