from scenario import Scenario, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "framing")
    channel = new_channel(seed, "framing")
    word = random_word(sc.rng)
    lanes = p.lanes
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)
    gap = p.delay_beats + 2 * p.job_cycles(p.n_reset, p.m_reset)
    short = (p.n_min - 1) // lanes

    def sig(beats, short_by=0):
        return signal_burst(channel, beats * lanes - short_by, 12.0, sync_word=word)[0]

    def stray(count, last_at=None):
        for k in range(count):
            sc.beat(sc.random_beat(), start=0, last=int(k == last_at), src=int(sc.rng.integers(0, 256)))

    # a plain burst
    sc.burst(sig(12), src=1)
    sc.idle(gap)

    # start while a burst is open, spaced three cycles or more; a burst that
    # follows another closely is kept shorter than N_MIN, so that no estimate
    # hangs on how soon the estimator frees up
    sc.burst(sig(5), src=2, tlast=False)
    sc.burst(sig(short), src=3)
    sc.idle(gap)

    # start one cycle after an accepted start: discarded up to its tlast
    sc.burst(sig(1), src=4, tlast=False)
    sc.burst(sig(4), src=5)
    sc.idle(gap)

    # start two cycles after an accepted start
    sc.burst(sig(2), src=6, tlast=False)
    sc.burst(sig(3), src=7)
    sc.idle(gap)

    # one-beat bursts on every cycle: only every third start is accepted
    for k in range(7):
        sc.burst(sig(1, short_by=lanes // 2), src=8 + k)
    sc.idle(gap)

    # a discarded burst without tlast ends at the next accepted start
    sc.burst(sig(1), src=16)
    sc.burst(sig(2), src=17, tlast=False)
    sc.burst(sig(short), src=18)
    sc.idle(gap)

    # beats with no open burst, each one counted
    stray(3, last_at=2)
    sc.idle(5)
    stray(1, last_at=0)
    sc.idle(gap)

    # an idle cycle inside a burst, then the rest of it without start
    sc.burst(sig(3), src=19, tlast=False)
    sc.idle(1)
    stray(3, last_at=2)
    sc.idle(gap)

    # after a discarded burst ends at its tlast, a beat without start is an error again
    sc.burst(sig(2), src=20, tlast=False)
    sc.burst(sig(2), src=21)
    stray(1)
    sc.idle(gap)

    # a long burst truncated inside its window keeps the symbols it got
    sc.burst(sig(7), src=22, tlast=False)
    sc.idle(1)
    sc.burst(sig(short), src=23, tlast=False)
    sc.burst(sig(short), src=24)
    sc.idle(gap)

    # a truncated burst that the 3-cycle rule ends
    sc.burst(sig(20), src=25, tlast=False)
    sc.beat(sig(1)[:, :lanes], start=1, last=1, src=26)
    sc.idle(1)
    sc.beat(sig(1)[:, :lanes], start=1, last=1, src=27)
    sc.idle(gap)
    sc.end_checks()
    return sc
