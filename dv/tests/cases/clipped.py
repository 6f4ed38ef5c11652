import numpy as np

from scenario import Scenario, new_channel, noise_burst, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "clipped")
    channel = new_channel(seed, "clipped")
    word = random_word(sc.rng)
    lanes = p.lanes
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)
    n, m = p.n_reset, p.m_reset
    spacing = p.job_cycles(n, m) + 16
    bursts = []

    # signal scaled into the clip, at 2, 3, 4 and 8 times the nominal level
    for scale in (2.0, 3.0, 4.0, 8.0):
        for snr in (10.0, 30.0):
            bursts.append(signal_burst(channel, n + 2 * lanes, snr, sync_word=word, scale=scale)[0])
    # full-scale noise lands on the corners
    for sigma in (400.0, 2000.0):
        bursts.append(noise_burst(channel, n, sigma))
    # every symbol on one corner, and on alternating corners
    corner = np.array([-512, -512, -512, -512])[:, None] * np.ones((1, n), dtype=np.int64)
    bursts.append(corner)
    alternate = corner.copy()
    alternate[:, 1::2] = 511
    bursts.append(alternate)
    # extremes of one component only
    edge = np.zeros((4, n), dtype=np.int64)
    edge[0], edge[3] = -512, 511
    bursts.append(edge)

    for sym in bursts:
        start = sc.burst(sym, src=int(sc.rng.integers(0, 256)))
        sc.until(start + max(spacing, -(-sym.shape[1] // lanes) + 8))
    sc.end_checks()
    return sc
