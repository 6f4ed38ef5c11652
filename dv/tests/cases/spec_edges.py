from refmodel import DEADLINE_TAIL
from scenario import Scenario, legal_m, legal_n, new_channel, random_word, signal_burst

CFG_WRITE = 7


def build(p, seed):
    sc = Scenario(p, seed, "spec_edges")
    # admission, the deadline and the capture of N and M are rules of the specification
    sc.exact_timing = ("slot_slack", "short_free", "job_free", "tail")
    sc.exact_capture = True
    channel = new_channel(seed, "spec_edges")
    rng = sc.rng
    word = random_word(rng)
    lanes = p.lanes
    quiet = p.delay_beats + p.job_cycles(p.n_max, p.m_max) + 64
    sources = iter(int(v) for v in rng.permutation(256))
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    def signal(count, freq=None, snr=15.0):
        return signal_burst(channel, count, snr, freq, sync_word=word)[0]

    def settings(n, m):
        sc.write(sc.now, "EST_CFG", n | (m << 16))
        sc.idle(24)

    # a short window frees its slot 4 cycles after its last window beat, while the other slot
    # holds a job
    n, m = p.n_min, p.m_max
    job = p.job_cycles(n, m)
    settings(n, m)
    for short_beats in sorted({1, 2, max(1, (p.n_min - 1) // lanes)}):
        for distance in range(max(1, 4 - short_beats), 10):
            first = sc.burst(signal(n), next(sources))
            sc.until(first + n // lanes + 2)
            short = sc.burst(signal(short_beats * lanes - int(rng.integers(0, lanes // 2))),
                             next(sources))
            if short + short_beats - 1 + distance + n // lanes + 8 > first + job:
                raise SystemExit("spec_edges: the job on arrival ends before the probe")
            sc.until(short + short_beats - 1 + distance)
            sc.burst(signal(n), next(sources))
            sc.idle(quiet)

    # a waiting job dropped at its deadline frees its slot 2 cycles later
    blocker = p.job_cycles(p.n_max, p.m_max)
    early = 10
    for wait_n, wait_m in [(p.n_min, m) for m in legal_m(p, [p.m_max, 4])]:
        latest = blocker - early
        wait_offset = latest - (p.delay_beats - p.job_cycles(wait_n, wait_m) - DEADLINE_TAIL)
        if wait_offset < p.n_max // lanes + 9 or latest - wait_offset <= wait_n // lanes + 2:
            continue
        for distance in range(-2, 9):
            settings(p.n_max, p.m_max)
            first = sc.burst(signal(p.n_max), next(sources))
            sc.write(first + CFG_WRITE, "EST_CFG", wait_n | (wait_m << 16))
            sc.until(first + wait_offset)
            sc.burst(signal(wait_n), next(sources))
            sc.until(first + latest + 1 + distance)
            sc.burst(signal(wait_n), next(sources))
            sc.idle(quiet)

    # a waiting job whose window ends after its last start is dropped once the window is complete
    beats = p.n_max // lanes
    for distance in range(3, 10):
        settings(p.n_max, p.m_max)
        first = sc.burst(signal(p.n_max), next(sources))
        sc.until(first + beats + 2)
        wait = sc.burst(signal(p.n_max), next(sources))
        sc.write(wait + CFG_WRITE, "EST_CFG", p.n_min | (1 << 16))
        sc.until(wait + beats - 1 + distance)
        sc.burst(signal(p.n_min), next(sources))
        sc.idle(quiet)

    # N and M are those of the last write that completes before the first beat
    for old, new in [((p.n_max, p.m_max), (p.n_min, 1)), ((p.n_min, 1), (p.n_max, p.m_max)),
                     ((p.n_min, p.m_max), (p.n_min, (p.m_max + 1) // 2))]:
        for offset in (-2, -1, 0, 1):
            settings(*old)
            first = sc.now + 4
            sc.write(first + offset - 1, "EST_CFG", new[0] | (new[1] << 16))
            sc.until(first)
            sc.burst(signal(p.n_max + lanes), next(sources))
            sc.idle(quiet)

    # lag 1 of the fourth power wraps at baud / 8, with every kind of unwrap
    edge = p.baud / 8
    for n in legal_n(p, [p.n_min, p.n_max]):
        for m in legal_m(p, [1, 2, 3, p.m_max]):
            settings(n, m)
            for fraction in (0.995, 0.999, 1.001, 1.005):
                for sign in (1, -1):
                    start = sc.burst(signal(n, sign * fraction * edge, 25.0), next(sources))
                    sc.until(start + max(p.job_cycles(n, m), n // lanes) + 24)
    sc.idle(quiet)
    sc.end_checks()
    return sc
