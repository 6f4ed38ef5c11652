from refmodel import DEADLINE_TAIL, Model
from scenario import Scenario, legal_m, legal_n, new_channel, outcome_note, random_word, signal_burst

CFG_WRITE = 7


def estimated_configs(p):
    # (N, M) of the bursts that follow the long job, from the longest job to the shortest
    picks = [(p.n_max, p.m_max)]
    picks += [(n, p.m_max) for n in legal_n(p, [512, p.n_min])]
    picks += [(p.n_min, m) for m in legal_m(p, [4, 1])]
    return list(dict.fromkeys(picks))


def edge_configs(p):
    # waiting jobs whose latest start is the end of the long job, with their window complete
    blocker = p.job_cycles(p.n_max, p.m_max)
    picks = []
    for n, m in estimated_configs(p):
        edge = blocker + DEADLINE_TAIL + p.job_cycles(n, m) - p.delay_beats
        if edge >= p.n_max // p.lanes and edge + n // p.lanes + 3 <= blocker:
            picks.append((n, m, edge))
    return picks


def build(p, seed):
    sc = Scenario(p, seed, "late_result")
    sc.exact_deadline = True
    sc.exact_capture = True
    channel = new_channel(seed, "late_result")
    rng = sc.rng
    word = random_word(rng)
    lanes = p.lanes
    spacing = p.start_spacing
    big = p.n_max | (p.m_max << 16)
    blocker = p.job_cycles(p.n_max, p.m_max)
    sources = [int(v) for v in rng.permutation(256)]
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)

    def signal(count):
        return signal_burst(channel, count, 15.0, sync_word=word)[0]

    def source():
        sources.append(sources.pop(0))
        return sources[-1]

    def one_beat():
        return signal(lanes - int(rng.integers(0, lanes)))

    def shorts_until(cycle):
        # one-beat bursts at the start spacing, the last one 4 cycles before 'cycle' so that
        # its slot is free again there
        while sc.now + 4 <= cycle:
            start = sc.burst(one_beat(), source())
            sc.until(start + spacing)
        sc.until(cycle)

    def episode(n, m, edge=None):
        # a job of N_MAX and M_MAX on arrival, and the settings of the bursts behind it
        sc.write(sc.now, "EST_CFG", big)
        sc.idle(24)
        first = sc.burst(signal(p.n_max), source())
        sc.write(first + CFG_WRITE, "EST_CFG", n | (m << 16))

        # a waiting job whose deadline falls at the end of the long job, between one-beat bursts
        if edge is not None:
            shorts_until(first + edge)
            sc.burst(signal(n), source())

        # one-beat bursts up to the end of the long job, then bursts of N symbols whose jobs can
        # start on arrival, each as soon as the one before ends, with one-beat bursts between
        job = p.job_cycles(n, m)
        start = first + blocker + 1
        span = p.delay_beats + 2 * blocker
        while start < first + blocker + span:
            shorts_until(start)
            sc.burst(signal(n), source())
            start += max(job, n // lanes + 4) + 1
        sc.idle(p.delay_beats + 2 * blocker + 64)

    for n, m in estimated_configs(p):
        episode(n, m)
    for n, m, edge in edge_configs(p):
        episode(n, m, edge)
    sc.end_checks()
    sc.notes.append("long job of N_MAX and M_MAX, then estimated bursts of N " +
                    ", ".join(f"{n} M {m}" for n, m in estimated_configs(p)) +
                    "; waiting jobs at their deadline behind it with N " +
                    ", ".join(f"{n} M {m}" for n, m, _ in edge_configs(p)))
    model = Model(p, sc).run()
    estimated = [b for b in model.bursts if b.estimated]
    arrival = sum(1 for b in estimated if b.job_start == b.t0)
    sc.notes.append(outcome_note(model))
    sc.notes.append(f"{arrival} of {len(estimated)} estimated jobs start on arrival, worst result margin "
                    f"{model.worst_margin[0]} cycles at first beat {model.worst_margin[1]}")
    return sc, model
