from refmodel import DEADLINE_TAIL, Model
from scenario import Scenario, new_channel, outcome_note, random_word, signal_burst

OFFSETS = range(0, 3)


def build(p, seed):
    sc = Scenario(p, seed, "drop_follow")
    sc.exact_deadline = True
    sc.exact_capture = True
    channel = new_channel(seed, "drop_follow")
    word = random_word(sc.rng)
    lanes = p.lanes
    sources = iter(int(v) for v in sc.rng.permutation(256))
    small = p.n_min | (min(4, p.m_max) << 16)
    big = p.n_max | (p.m_max << 16)
    beats = p.n_max // lanes
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    def signal(count):
        return signal_burst(channel, count, 15.0, sync_word=word)[0]

    # A job of N_MIN on arrival keeps the correlator busy at the first beat of a window of
    # N_MAX, which then waits and misses its deadline. The job is dropped when its window is
    # complete, or in the cycle before its latest start where that comes later, and a burst of
    # N_MAX follows 0 to 2 cycles after the drop. It can start on arrival only from the cycle
    # after the drop, and as a waiting job it misses its own deadline.
    for offset in OFFSETS:
        sc.write(sc.now, "EST_CFG", small)
        sc.idle(24)
        first = sc.burst(signal(p.n_min), next(sources))
        sc.write(first, "EST_CFG", big)
        sc.until(first + p.n_min // lanes)
        waiting = sc.burst(signal(p.n_max), next(sources))
        latest = waiting + p.delay_beats - p.job_cycles(p.n_max, p.m_max) - DEADLINE_TAIL
        drop = max(latest - 1, waiting + beats)
        sc.until(drop + offset)
        sc.burst(signal(p.n_max), next(sources), tag=offset)
        sc.idle(p.delay_beats + 2 * p.job_cycles(p.n_max, p.m_max) + 64)
    sc.end_checks()

    model = Model(p, sc).run()
    followers = {b.t0: b for b in model.bursts}
    kinds = []
    for t0, offset in sorted(sc.tags.items()):
        burst = followers[t0]
        start = "on arrival" if burst.job_start == t0 else "waiting"
        kinds.append(f"{offset}: {'est' if burst.estimated else 'busy'} {start}")
    sc.notes.append(outcome_note(model))
    sc.notes.append("followers by cycles after the drop " + ", ".join(kinds))
    return sc, model
