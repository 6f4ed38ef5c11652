from refmodel import MARGIN, NOMINAL_TIMING
from scenario import Scenario, legal_m, legal_n, new_channel, random_word, signal_burst

SWEEP = range(-2, 3)
CFG_WRITE = 8


def edge_distance(p, n, m):
    # first-beat distance at which the waiting job starts exactly at its last allowed cycle
    return p.job_cycles(p.n_max, p.m_max) + NOMINAL_TIMING["tail"] + p.job_cycles(n, m) - p.delay_beats


def fits(p, n, m):
    # the first job ends the wait, away from the arrival test and the window's readiness
    lowest = max(p.n_max // p.lanes, CFG_WRITE + 1 + MARGIN)
    blocker = p.job_cycles(p.n_max, p.m_max)
    edge = edge_distance(p, n, m)
    return edge + SWEEP[0] >= lowest and edge + SWEEP[-1] + n // p.lanes + MARGIN <= blocker


def waiting_configs(p):
    picks = []
    for n in legal_n(p, [p.n_max, 512, p.n_min]):
        for m in reversed(legal_m(p, range(1, p.m_max + 1))):
            if fits(p, n, m) and (n, m) not in picks:
                picks.append((n, m))
                break
    return picks


def build(p, seed):
    picks = waiting_configs(p)
    if not picks:
        raise SystemExit("deadline_edge: no waiting job can reach its deadline in this build")
    sc = Scenario(p, seed, "deadline_edge")
    sc.exact_deadline = True
    channel = new_channel(seed, "deadline_edge")
    word = random_word(sc.rng)
    sources = [int(v) for v in sc.rng.permutation(256)]
    big = p.n_max | (p.m_max << 16)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    for n, m in picks:
        edge = edge_distance(p, n, m)
        for offset in SWEEP:
            # a full-size job on arrival, then a waiting job whose deadline falls near its end
            sc.write(sc.now, "EST_CFG", big)
            sc.idle(24)
            sym, _ = signal_burst(channel, p.n_max, 15.0, sync_word=word)
            first = sc.burst(sym, src=sources.pop())
            sc.write(first + CFG_WRITE, "EST_CFG", n | (m << 16))
            sc.until(first + edge + offset)
            sym, _ = signal_burst(channel, n, 15.0, sync_word=word)
            sc.burst(sym, src=sources.pop())
            sc.idle(p.delay_beats + p.job_cycles(p.n_max, p.m_max) + 64)
    sc.end_checks()
    sc.notes.append("waiting jobs " + ", ".join(f"N {n} M {m}" for n, m in picks)
                    + f", first beats {SWEEP[0]} to {SWEEP[-1]} cycles from the edge")
    return sc
