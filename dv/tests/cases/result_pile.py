from refmodel import DEADLINE_TAIL, FragileSchedule, Model
from scenario import Scenario, legal_m, legal_n, new_channel, outcome_note, random_word, signal_burst

GAP = 2
CFG_WRITE = 7
CLEAR = 9
LATENCY_N = 512
LATENCY_M = 16
LATENCY_LIMIT = 80


def waiting_configs(p):
    # (N, M) of the waiting job: the largest M at N_MIN and at 512, and one- and two-pass jobs
    picks = [(n, p.m_max) for n in legal_n(p, [p.n_min, LATENCY_N])]
    if p.m_max > LATENCY_M and legal_n(p, [LATENCY_N]):
        picks.append((LATENCY_N, LATENCY_M))
    picks += [(p.n_min, m) for m in legal_m(p, [1, 3])]
    return picks


def build(p, seed):
    channel = new_channel(seed, "result_pile")
    rng = channel.rng
    word = random_word(rng)
    lanes = p.lanes
    big = p.n_max | (p.m_max << 16)
    blocker = p.job_cycles(p.n_max, p.m_max)
    short_max = max(1, (p.n_min - 1) // lanes)
    # the latency figure is the production build's
    probe_limit = LATENCY_LIMIT if (lanes, p.n_max, p.m_max) == (64, 1024, 16) else -1
    offsets = (0, 1, -1, -4) if p.delay_beats < 256 else (0,)

    def signal(count):
        return signal_burst(channel, count, 14.0, sync_word=word)[0]

    def short_sym():
        beats = int(rng.choice([1, 1, 1, 2, short_max]))
        return signal(beats * lanes - int(rng.integers(0, lanes)))

    episodes = []
    items = []

    def add(sym, src):
        items.append({"sym": sym, "src": src, "gap": GAP})
        return len(items) - 1

    for n, m in waiting_configs(p):
        for offset in offsets:
            pool = [int(v) for v in rng.choice(256, 3, replace=False)]
            episode = {"n": n, "m": m, "offset": offset, "before": [], "after": [], "probe": None}
            episode["blocker"] = add(signal(p.n_max), pool[0])
            episode["wait"] = add(signal(n + int(rng.integers(0, 2 * lanes))), pool[1])
            episode["before"] = [add(short_sym(), int(rng.choice(pool))) for _ in range(blocker)]
            if (n, m) == (LATENCY_N, LATENCY_M):
                episode["probe"] = add(signal(n + int(rng.integers(0, 4 * lanes))), pool[2])
            span = 0
            while span < p.delay_beats + blocker:
                if rng.random() < 0.25:
                    size = int(rng.choice([n, p.n_min, 2 * n]))
                    sym = signal(size + int(rng.integers(-lanes + 1, 3 * lanes)))
                else:
                    sym = short_sym()
                episode["after"].append(add(sym, int(rng.choice(pool))))
                span += -(-sym.shape[1] // lanes) + GAP
            episodes.append(episode)

    pool = [int(v) for v in rng.choice(256, 3, replace=False)]
    final = [(signal(p.n_max), pool[0])]
    while len(final) * (GAP + 1) < blocker + DEADLINE_TAIL + 40:
        final.append((signal(lanes - int(rng.integers(0, lanes))), int(rng.choice(pool))))

    def queue(sc, keys, until):
        # bursts at the highest legal rate that end CLEAR cycles before 'until'
        used = []
        for key in keys:
            item = items[key]
            beats = -(-item["sym"].shape[1] // lanes)
            if until is not None and sc.now + item["gap"] + beats + CLEAR > until:
                break
            sc.idle(item["gap"])
            sc.burst(item["sym"], item["src"], tag=key)
            used.append(key)
        return used

    def run():
        sc = Scenario(p, seed, "result_pile")
        sc.exact_deadline = True
        sc.reset(4)
        sc.write_sync_word(sc.now + 2, word)
        sc.idle(40)
        for episode in episodes:
            n, m = episode["n"], episode["m"]
            sc.write(sc.now, "EST_CFG", big)
            sc.idle(24)

            # a full job on arrival, then the waiting job's settings inside it
            item = items[episode["blocker"]]
            first = sc.burst(item["sym"], item["src"], tag=episode["blocker"])
            sc.write(first + CFG_WRITE, "EST_CFG", n | (m << 16))

            # the waiting job starts when the blocker ends, as late as its deadline allows
            latest = p.delay_beats - p.job_cycles(n, m) - DEADLINE_TAIL
            wait_at = max(first + blocker - latest + episode["offset"], sc.now + GAP)
            shorts = episode["before"]
            shorts = shorts[len(queue(sc, shorts, wait_at)):]
            sc.until(wait_at)
            item = items[episode["wait"]]
            sc.burst(item["sym"], item["src"], tag=episode["wait"])

            # results of short and refused bursts pile up behind it; the probe then finds
            # the correlator and a solver context free, with the pile still draining
            if episode["probe"] is not None:
                probe_at = first + blocker + p.job_cycles(n, m) + CLEAR
                queue(sc, shorts, probe_at)
                sc.until(probe_at)
                item = items[episode["probe"]]
                sc.burst(item["sym"], item["src"], tag=episode["probe"], latency=probe_limit)
            queue(sc, episode["after"], None)
            sc.idle(p.delay_beats + blocker + 64)

        # one-beat bursts at the highest rate for as long as a full job takes, so that every
        # status waits behind the blocker's result
        sc.write(sc.now, "EST_CFG", big)
        sc.idle(24)
        sc.burst(*final[0])
        for sym, src in final[1:]:
            sc.idle(GAP)
            sc.burst(sym, src)
        sc.idle(p.delay_beats + blocker + 64)
        sc.end_checks()
        return sc

    # episodes start from an idle block, so the earliest open decision of each moves at once
    fixed = {e["blocker"] for e in episodes} | {e["wait"] for e in episodes} | \
        {e["probe"] for e in episodes if e["probe"] is not None}
    for _ in range(100):
        sc = run()
        try:
            model = Model(p, sc).run()
            break
        except FragileSchedule as error:
            keys = sorted(sc.tags[t0] for t0 in error.starts if t0 in sc.tags)
            if not keys or fixed & set(keys):
                raise
            for episode in episodes:
                mine = [k for k in keys if k in episode["before"] + episode["after"]]
                if mine:
                    items[mine[0]]["gap"] += CLEAR
    else:
        raise RuntimeError("result_pile did not settle")
    sc.notes.append(outcome_note(model))
    return sc, model
