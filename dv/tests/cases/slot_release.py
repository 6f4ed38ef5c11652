from scenario import Scenario, new_channel, random_word, signal_burst

CFG_LEAD = 4


def release(p, start, n, m, on_arrival, window=None):
    # first cycle in which a burst's first beat finds the slot of this job free
    window = n if window is None else window
    beats = -(-window // p.lanes)
    pass_len = p.pass_cycles(beats * p.lanes)
    passes = -(-m // 2)
    if on_arrival and passes == 1:
        return start + pass_len + 3
    return start + (passes - 1) * pass_len + beats + 1


def build(p, seed):
    sc = Scenario(p, seed, "slot_release")
    sc.exact_capture = True
    channel = new_channel(seed, "slot_release")
    rng = sc.rng
    word = random_word(rng)
    lanes = p.lanes
    quiet = p.delay_beats + 2 * p.job_cycles(p.n_max, p.m_max) + 64
    sources = iter(int(v) for v in rng.permutation(256))
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    n_long = min(512, p.n_max)
    m_long = min(16, p.m_max)
    probe = (p.n_min, 1)
    done = []

    def signal(count):
        return signal_burst(channel, count, 15.0, sync_word=word)[0]

    def settings(cycle, n, m):
        sc.write(cycle, "EST_CFG", n | (m << 16))

    def burst_at(cycle, count):
        sc.until(cycle)
        return sc.burst(signal(count), next(sources))

    # a job on arrival, then a waiting job that holds the other slot, and the probe one
    # cycle before the first slot frees or in that cycle
    def on_arrival(n, m, offset):
        first = sc.now + CFG_LEAD
        free = release(p, first, n, m, True)
        wait = first + n // lanes + CFG_LEAD
        if wait + max(3, p.n_min // lanes) > free - 1:
            return False
        settings(sc.now, n, m)
        burst_at(first, n)
        settings(sc.now + 2, *probe)
        burst_at(wait, p.n_min)
        burst_at(free + offset, p.n_min)
        sc.idle(quiet)
        return True

    # a one-pass job on arrival ends a few cycles after its window, so a short window of
    # three beats holds the other slot instead
    def one_pass(n, m, offset):
        first = sc.now + CFG_LEAD
        free = release(p, first, n, m, True)
        short = first + n // lanes
        if short + 3 > free - 1 or short + 3 + 3 <= free:
            return False
        settings(sc.now, n, m)
        burst_at(first, n)
        burst_at(short, 3 * lanes - lanes // 2)
        burst_at(free + offset, n)
        sc.idle(quiet)
        return True

    # a waiting job behind a long job, the long job's slot taken again in its release cycle,
    # and the probe around the release of the waiting job's slot
    def stored(n, m, offset):
        first = sc.now + CFG_LEAD
        wait = first + n_long // lanes + CFG_LEAD
        start = first + p.job_cycles(n_long, m_long)
        refill = release(p, first, n_long, m_long, True)
        free = release(p, start, n, m, False)
        # a full window holds its slot until its own job, a short one of two beats until 5
        # cycles after its first beat
        refill_beats = p.n_min // lanes
        if refill + refill_beats > free - 1:
            refill_beats = 2
            if refill + 2 + 3 <= free:
                return False
        if refill + max(3, refill_beats) > free - 1 or wait + n // lanes + CFG_LEAD > refill:
            return False
        settings(sc.now, n_long, m_long)
        burst_at(first, n_long)
        settings(sc.now + 2, n, m)
        burst_at(wait, n)
        settings(sc.now + 2, *probe)
        burst_at(refill, refill_beats * lanes)
        burst_at(free + offset, p.n_min)
        sc.idle(quiet)
        return True

    plans = [("on arrival", on_arrival, n_long, m_long),
             ("on arrival, short passes", on_arrival, p.n_min, m_long),
             ("one pass on arrival", one_pass, p.n_min, 2),
             ("waiting", stored, n_long, min(4, p.m_max)),
             ("waiting, one short pass", stored, p.n_min, 1)]
    for name, runner, n, m in plans:
        if "short" in name and n // lanes >= p.solve_pass_min:
            continue
        if all([runner(n, m, offset) for offset in (-1, 0)]):
            done.append(name)
    if len(done) < 2:
        raise SystemExit("slot_release: fewer than two kinds of job fit this build")
    sc.end_checks()
    sc.notes.append("slot release probed for jobs " + "; ".join(done))
    return sc
