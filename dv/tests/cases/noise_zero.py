import json

from scenario import Scenario, new_channel, noise_burst, random_word, signal_burst, zero_burst

SOURCES = [3, 17, 90, 201]
PER_KIND = 100


def build(p, seed):
    sc = Scenario(p, seed, "noise_zero")
    channel = new_channel(seed, "noise_zero")
    word = random_word(sc.rng)
    sc.reset(4)
    sc.write_sync_word(sc.now + 2, word)
    sc.idle(40)
    kinds = {}

    def send(kind, sym, src, n):
        start = sc.burst(sym, src=src)
        kinds[start] = (kind, src)
        sc.until(start + p.job_cycles(n, p.m_reset) + 12)

    # half of each kind at the reset N, half at N_MIN
    for n in (p.n_reset, p.n_min):
        if n != p.n_reset:
            sc.write(sc.now, "EST_CFG", n | (p.m_reset << 16))
            sc.idle(20)
        for src in SOURCES:
            sym, _ = signal_burst(channel, n, 12.0, sync_word=word)
            send("signal", sym, src, n)
        order = ["noise"] * (PER_KIND // 2) + ["zero"] * (PER_KIND // 2)
        sc.rng.shuffle(order)
        for k, kind in enumerate(order):
            src = SOURCES[k % len(SOURCES)]
            sym = noise_burst(channel, n) if kind == "noise" else zero_burst(n)
            send(kind, sym, src, n)
    sc.end_checks()

    def save(model):
        rows = [{"seq": b.seq, "kind": kinds[b.t0][0], "src": b.src, "model_fallback": int(b.fallback)}
                for b in model.bursts]
        return json.dumps({"meta": p.meta(), "bursts": rows}, indent=0) + "\n"

    sc.extra["robustness.json"] = save
    return sc
