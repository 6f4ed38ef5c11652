from scenario import Scenario, drain_time, new_channel, random_word, signal_burst


def build(p, seed):
    sc = Scenario(p, seed, "irq_overrun")
    channel = new_channel(seed, "irq_overrun")
    word = random_word(sc.rng)
    lanes = p.lanes
    depth = p.buf_depth
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.write(sc.now + 2, "IRQ_EN", 0xFF)
    sc.idle(40)

    # a burst twice the buffer depth under a stall loses beats, and the one-beat
    # bursts that follow it find the buffer full and are lost
    first = sc.burst(signal_burst(channel, 2 * depth * lanes, 12.0, sync_word=word)[0], src=10)
    sc.idle(2)
    for k in range(6):
        sc.burst(signal_burst(channel, lanes // 2, 12.0, sync_word=word)[0], src=11 + k)
        sc.idle(2)
    stall_from = first + p.delay_beats - 8
    stall_to = sc.now + p.delay_beats + p.sync_span // lanes + 48 + 16
    sc.stall(stall_from, stall_to - stall_from)
    sc.notes.append(f"tready low from {stall_from} to {stall_to - 1}")

    quiet = drain_time(p, sc.now, 2 * depth) + 2 * depth
    sc.read(quiet, "STATUS")
    sc.write(quiet + 2, "STATUS", 0xFF)
    sc.read(quiet + 4, "STATUS")
    sc.until(quiet + 24)

    # a burst after the drain flows normally
    start = sc.burst(signal_burst(channel, p.n_reset, 12.0, sync_word=word)[0], src=20)
    sc.until(drain_time(p, start, p.n_reset // lanes))
    sc.mode = "overrun"
    sc.end_checks()
    return sc
