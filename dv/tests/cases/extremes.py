import itertools

import numpy as np

from scenario import Scenario, new_channel, signal_burst

EXTREME = (-512, 511)


def tuples():
    # every corner of X and Y, then zeros on the axes, then 22.5 degrees off an axis, where the
    # second squaring is largest in its imaginary part
    rows = list(itertools.product(EXTREME, repeat=4))
    rows += [t for t in itertools.product((-512, 0, 511), repeat=4) if 0 in t]
    tilted = [(473, 196), (473, -196), (-473, 196), (-473, -196), (196, 473), (-196, -473)]
    rows += [x + y for x, y in zip(tilted, tilted[1:] + tilted[:1])]
    return np.array(rows, dtype=np.int64).T


def extreme_beats(p, rng, count, phase):
    # the first and last lanes take every tuple in turn, the other lanes a random one
    table = tuples()
    size = table.shape[1]
    beats = []
    for k in range(count):
        picks = rng.integers(0, size, p.lanes)
        picks[0] = (phase + k) % size
        picks[-1] = (phase + k + size // 2) % size
        beats.append(table[:, picks])
    return np.concatenate(beats, axis=1), size


def build(p, seed):
    sc = Scenario(p, seed, "extremes")
    channel = new_channel(seed, "extremes")
    rng = sc.rng
    lanes = p.lanes
    n, m = p.n_max, p.m_reset
    window = n // lanes
    job = p.job_cycles(n, m)
    sc.reset(4)
    sc.write(sc.now + 2, "EST_CFG", n | (m << 16))
    sc.idle(40)
    size = tuples().shape[1]

    def send(sym):
        start = sc.burst(sym, src=int(rng.integers(0, 256)), garbage=False)
        sc.until(start + max(job, sym.shape[1] // lanes) + 16)

    # windows of extremes, so that every tuple reaches the fourth power on both edge lanes
    for phase in range(0, size, window):
        sym, _ = extreme_beats(p, rng, window + 4, phase)
        send(sym)

    # a clean window sets a step, and the extremes after it are derotated at every phase
    for _ in range(3):
        head = signal_burst(channel, n, 15.0)[0]
        body, _ = extreme_beats(p, rng, size, int(rng.integers(0, size)))
        send(np.concatenate((head, body), axis=1))

    sc.idle(p.delay_beats + 200)
    sc.end_checks()
    sc.notes.append(f"{size} tuples of extreme symbols, windows of {window} beats")
    return sc
