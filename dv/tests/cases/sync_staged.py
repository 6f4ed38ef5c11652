from scenario import Scenario, drain_time, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "sync_staged")
    channel = new_channel(seed, "sync_staged")
    rng = sc.rng
    first_word, second_word = random_word(rng), random_word(rng)
    mixed_last = int(rng.integers(0, 1 << 32))
    mixed_word = (second_word & ((1 << 96) - 1)) | (mixed_last << 96)
    n, m = p.n_reset, p.m_reset
    spacing = p.job_cycles(n, m) + 16
    quiet = p.delay_beats + 32 + 16
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, first_word)
    sc.idle(40)

    def send(words, count=4):
        start = None
        for k in range(count):
            word = words[k % len(words)]
            sym, _ = signal_burst(channel, n + int(rng.integers(0, 3 * p.lanes)), 12.0, sync_word=word)
            start = sc.burst(sym, src=int(rng.integers(0, 256)))
            sc.until(start + spacing)
        return start

    # the first word is active
    send([first_word, second_word])

    # staging three words during traffic changes nothing that bursts see
    start = sc.now
    for k in range(3):
        sc.write(start + 6 + 20 * k, 0x020 + 4 * k, (second_word >> (32 * k)) & 0xFFFFFFFF)
    send([first_word, second_word], 6)
    for k in range(4):
        sc.read(sc.now + 2, 0x020 + 4 * k)

    # the fourth write switches all four words at once
    sc.idle(quiet)
    sc.write(sc.now, "SYNC_WORD3", (second_word >> 96) & 0xFFFFFFFF)
    sc.idle(24)
    send([second_word, first_word])

    # writing only the fourth word again takes the staged three with it
    sc.idle(quiet)
    sc.write(sc.now, "SYNC_WORD3", mixed_last)
    sc.idle(24)
    last = send([mixed_word, second_word])
    sc.until(drain_time(p, last, n // p.lanes + 3))
    for k in range(4):
        sc.read(sc.now, 0x020 + 4 * k)
    sc.end_checks()
    return sc
