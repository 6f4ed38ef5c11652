from scenario import Scenario, drain_time, new_channel, noise_burst, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "apb_table")
    channel = new_channel(seed, "apb_table")
    rng = sc.rng
    word = random_word(rng)
    n, m = p.n_reset, p.m_reset
    beats = n // p.lanes
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    cycle = sc.now + 12

    def entry(index):
        return 0x400 + 4 * index

    def quiet_after(start):
        return start + p.delay_beats + 2 * 8 + 4

    def good(src):
        sym, _ = signal_burst(channel, n, 14.0, sync_word=word)
        return sc.burst(sym, src=src)

    # plain writes and reads
    for index in (0, 5, 77, 255):
        sc.write(cycle, entry(index), int(rng.integers(0, 1 << 32)))
        sc.read(cycle, entry(index))
        cycle += 4
    for k in range(8):
        sc.read(cycle, 0x080 + 4 * k)
        cycle += 2

    # a reliable burst writes its entry over the earlier APB value
    sc.until(cycle + 20)
    start = good(5)
    cycle = quiet_after(start)
    sc.read(cycle, entry(5))
    sc.read(cycle, "TBL_VALID0")

    # an APB write before a fallback burst is what the burst applies
    sc.write(cycle + 4, entry(6), 0x00C0FFEE)
    sc.until(cycle + 40)
    start = sc.burst(noise_burst(channel, n), src=6)
    cycle = quiet_after(start)

    # an APB write well before a reliable burst's write-back is overwritten
    sc.write(cycle, entry(12), 0x12121212)
    sc.until(cycle + 40)
    start = good(12)
    cycle = quiet_after(start)
    sc.read(cycle, entry(12))

    # APB writes to one entry all through a burst's write-back: the last one is after it
    sc.until(cycle + 20)
    start = good(9)
    last_value = None
    for k, when in enumerate(range(start - 6, start + p.delay_beats + 12, 6)):
        last_value = int(rng.integers(0, 1 << 32))
        sc.write(when, entry(9), last_value, allow_conflict=True)
        sc.read(when + 2, entry(5))
        if k % 4 == 0:
            sc.read(when + 4, entry(9), allow_x=True)
            sc.read(when + 4, "TBL_VALID0", allow_x=True)
    cycle = quiet_after(start) + 20
    sc.write(cycle, entry(9), 0x0BADBEEF)
    sc.read(cycle + 2, entry(9))
    sc.until(cycle + 40)
    start = sc.burst(noise_burst(channel, n), src=9)
    cycle = quiet_after(start)

    # writes to other entries while a write-back is in flight
    sc.until(cycle + 20)
    start = good(40)
    for k, when in enumerate(range(start, start + p.delay_beats, 10)):
        sc.write(when, entry(41 + k), 0x41000000 + k)
        sc.read(when + 3, entry(41 + k))
    cycle = quiet_after(start)
    sc.read(cycle, entry(40))
    sc.read(cycle, "TBL_VALID1")

    # clearing the valid bits leaves the next fallback with nothing stored
    sc.write(cycle + 4, "CTRL", 0x2)
    for k in range(8):
        sc.read(cycle + 6, 0x080 + 4 * k)
    sc.read(cycle + 6, entry(5))
    sc.until(cycle + 60)
    start = sc.burst(noise_burst(channel, n), src=5)
    sc.until(start + beats + p.job_cycles(n, m) + 16)
    start = good(5)
    cycle = quiet_after(start)
    sc.read(cycle, entry(5))
    sc.until(drain_time(p, start, beats))
    sc.end_checks()
    for k in range(8):
        sc.read(None, 0x080 + 4 * k)
    return sc
