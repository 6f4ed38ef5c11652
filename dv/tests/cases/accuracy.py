import json

import numpy as np

import floatmodel
from scenario import Scenario, new_channel, random_word, signal_burst

SNR_POINTS = [6.0, 8.0, 10.0, 12.0]
BURSTS_PER_POINT = 200
OFFSET_LIMIT = 3e9
LINEWIDTH = 100e3
N = 512
M = 16


def build(p, seed):
    if p.n_max < N or p.m_max < M:
        raise SystemExit("accuracy needs N_MAX >= 512 and M_MAX >= 16")
    sc = Scenario(p, seed, "accuracy")
    channel = new_channel(seed, "accuracy", linewidth=LINEWIDTH)
    word = random_word(sc.rng)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    if (p.n_reset, p.m_reset) != (N, M):
        sc.write(sc.now + 10, "EST_CFG", N | (M << 16))
    sc.idle(40)

    # one estimate per job length plus a margin keeps every burst on an idle estimator
    spacing = p.job_cycles(N, M) + 12
    rows = []
    windows = []
    for snr in SNR_POINTS:
        for _ in range(BURSTS_PER_POINT):
            freq = float(channel.rng.uniform(-OFFSET_LIMIT, OFFSET_LIMIT))
            sym, _ = signal_burst(channel, N, snr, freq, sync_word=word)
            start = sc.burst(sym, src=int(sc.rng.integers(0, 256)))
            windows.append(sym[:, :N])
            rows.append({"t0": start, "snr_db": snr, "offset_hz": freq})
            sc.until(start + spacing)
    windows = np.array(windows)
    flt, _ = floatmodel.estimate(windows[:, 0] + 1j * windows[:, 1], windows[:, 2] + 1j * windows[:, 3], M)
    for row, value in zip(rows, flt):
        row["float_hz"] = float(value * p.baud)
    sc.read_counters(None, ["BURSTS_IN", "ESTIMATED", "FB_BUSY", "FB_SHORT"])

    def save(model):
        by_start = {b.t0: b for b in model.bursts}
        for row in rows:
            burst = by_start[row["t0"]]
            row["seq"] = burst.seq
            row["model_est"] = burst.est
        meta = dict(p.meta(), n=N, m=M, linewidth_hz=LINEWIDTH, snr_points=SNR_POINTS,
                    mcrb_hz=[float(floatmodel.mcrb_std(s, N, p.baud)) for s in SNR_POINTS])
        return json.dumps({"meta": meta, "bursts": rows}, indent=0) + "\n"

    sc.extra["accuracy.json"] = save
    return sc
