from scenario import Scenario, drain_time, legal_m, legal_n, new_channel, noise_burst, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "reset_mid")
    channel = new_channel(seed, "reset_mid")
    word = random_word(sc.rng)
    lanes = p.lanes
    n = legal_n(p, [256])[0]
    m = (legal_m(p, [8]) or [p.m_max])[-1]
    job = p.job_cycles(n, m)
    sc.reset(4)

    # settings away from their reset values
    sc.write_sync_word(sc.now + 2, word)
    sc.write(sc.now + 2, "EST_CFG", n | (m << 16))
    sc.write(sc.now + 2, "QUAL_THR", 0x0800)
    sc.write(sc.now + 2, "CPE_CFG", 12)
    sc.write(sc.now + 2, "SYNC_CFG", 1 | (0x90 << 8))
    sc.write(sc.now + 2, "IRQ_EN", 0xFF)
    sc.idle(40)
    for k in range(6):
        sym, _ = signal_burst(channel, n + 3 * lanes, 12.0, sync_word=word, sync_offset=1)
        start = sc.burst(sym, src=1 + k % 3)
        sc.until(start + job + 16)

    # reset in the middle of a long burst whose first beats have already left
    long_beats = p.delay_beats + 96
    sym, _ = signal_burst(channel, long_beats * lanes, 12.0, sync_word=word, sync_offset=1)
    cut = p.delay_beats + 80
    start = sc.burst(sym[:, :cut * lanes], src=2, tlast=False)
    sc.reset(3)

    # first cycle after reset: the rest of that burst, without start, and an APB read
    released = sc.now
    sc.read(released, "EST_CFG")
    rest = sym[:, cut * lanes:(cut + 5) * lanes]
    for k in range(5):
        sc.beat(rest[:, k * lanes:(k + 1) * lanes], start=0, last=int(k == 4), src=2)
    sc.idle(20)

    # the table was cleared, so a noise burst from source 1 finds nothing stored
    start = sc.burst(noise_burst(channel, p.n_reset), src=1)
    sc.until(start + p.job_cycles(p.n_reset, p.m_reset) + 16)
    zero_word_sym, _ = signal_burst(channel, p.n_reset + lanes, 12.0, sync_word=0)
    start = sc.burst(zero_word_sym, src=5)
    sc.until(start + p.job_cycles(p.n_reset, p.m_reset) + 16)
    for k in range(3):
        sym, _ = signal_burst(channel, p.n_reset, 12.0, sync_word=0)
        start = sc.burst(sym, src=6 + k)
        sc.until(start + p.job_cycles(p.n_reset, p.m_reset) + 16)
    quiet = drain_time(p, start, p.n_reset // lanes)
    for name in ("EST_CFG", "QUAL_THR", "CPE_CFG", "SYNC_CFG", "IRQ_EN", "SYNC_WORD0", "SYNC_WORD3",
                 "STATUS", "FRAMING", "BURSTS_IN", "TRUNCATED", "NO_STORED", "TBL_VALID0"):
        sc.read(quiet, name)
    sc.until(quiet + 40)

    # reset with the port idle and bursts in the delay line
    sc.write_sync_word(sc.now, word)
    sc.idle(20)
    for k in range(3):
        sym, _ = signal_burst(channel, 2 * lanes + k * lanes, 12.0, sync_word=word)
        sc.burst(sym, src=20 + k)
        sc.idle(4)
    sc.idle(30)
    sc.reset(5)

    # first cycle after reset: a burst start and an APB access
    sc.read(sc.now, "ID")
    sc.write(sc.now + 2, "IRQ_EN", 0x0F)
    for k in range(4):
        sym, _ = signal_burst(channel, p.n_reset + k * lanes // 2, 12.0, sync_word=0)
        start = sc.burst(sym, src=30 + k)
        sc.until(start + p.job_cycles(p.n_reset, p.m_reset) + 16)
    sc.end_checks()
    sc.read(None, "IRQ_EN")
    return sc
