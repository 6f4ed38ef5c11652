from scenario import Scenario, new_channel, random_word, signal_burst

# A full-size job that finds the estimator idle, then one-beat bursts four cycles apart. Each
# one takes the second window slot and frees it in time for the next, so every one is admitted
# and ends short behind the job. bcr_xcorr keeps their ends behind the job's own and sends them
# one a cycle once the job's last lag pair is out, while bcr_solve still waits for the job's
# estimate. About 29 ends then arrive at the 16-entry end queue of bcr_solve, which overflows.
SHORTS = 40


def build(p, seed):
    sc = Scenario(p, seed, "end_backlog")
    channel = new_channel(seed, "end_backlog")
    word = random_word(sc.rng)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.write(sc.now + 10, "EST_CFG", p.n_max | (p.m_max << 16))
    sc.idle(40)

    sym, _ = signal_burst(channel, p.n_max, 15.0, sync_word=word)
    start = sc.burst(sym, src=1)
    for k in range(SHORTS):
        sc.until(start + p.start_spacing + 1)
        sym, _ = signal_burst(channel, 1, 15.0)
        start = sc.burst(sym, src=2 + k % 8)
    sc.idle(p.delay_beats + p.job_cycles(p.n_max, p.m_max) + 64)
    sc.end_checks()
    sc.notes.append(f"one job of N {p.n_max} M {p.m_max}, then {SHORTS} one-beat bursts "
                    f"{p.start_spacing + 1} cycles apart")
    return sc
