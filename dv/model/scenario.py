import numpy as np

from channel import Channel, quantize, stream
from refmodel import PORT_TIMING, ApbOp, FragileSchedule, Model

ADDR = {"ID": 0x000, "CTRL": 0x004, "EST_CFG": 0x008, "QUAL_THR": 0x00C, "CPE_CFG": 0x010,
        "SYNC_CFG": 0x014, "STATUS": 0x018, "IRQ_EN": 0x01C, "SYNC_WORD0": 0x020,
        "SYNC_WORD1": 0x024, "SYNC_WORD2": 0x028, "SYNC_WORD3": 0x02C,
        "BURSTS_IN": 0x040, "ESTIMATED": 0x044, "FB_QUALITY": 0x048, "FB_SHORT": 0x04C,
        "FB_BUSY": 0x050, "NO_STORED": 0x054, "SYNC_ABSENT": 0x058, "SLIPS": 0x05C,
        "OVERRUN": 0x060, "DROPPED": 0x064, "LOST": 0x068, "FRAMING": 0x06C, "TRUNCATED": 0x070,
        "SRC_TABLE": 0x400}
ADDR.update({f"TBL_VALID{k}": 0x080 + 4 * k for k in range(8)})

COUNTER_NAMES = ["BURSTS_IN", "ESTIMATED", "FB_QUALITY", "FB_SHORT", "FB_BUSY", "NO_STORED",
                 "SYNC_ABSENT", "SLIPS", "OVERRUN", "DROPPED", "LOST", "FRAMING", "TRUNCATED"]


class Scenario:
    def __init__(self, p, seed, name):
        self.p = p
        self.seed = seed
        self.name = name
        self.rng = stream(seed, name + " scenario")
        self.rst_n, self.tvalid, self.tlast, self.tuser, self.beat_ref, self.tready = [], [], [], [], [], []
        self.beat_store = []
        self.apb = []
        self.mode = "exact"
        self.allow_fragile = False
        self.exact_deadline = False
        # schedule timings taken as exact, and settings captured exactly at the first beat
        self.exact_timing = PORT_TIMING
        self.exact_capture = False
        self.latency = {}
        self.notes = []
        self.extra = {}
        self.tags = {}

    @property
    def now(self):
        return len(self.rst_n)

    # cycles

    def cycle(self, rst_n=1, tvalid=0, tlast=0, tuser=0, ref=-1, tready=1):
        self.rst_n.append(rst_n)
        self.tvalid.append(tvalid)
        self.tlast.append(tlast)
        self.tuser.append(tuser)
        self.beat_ref.append(ref)
        self.tready.append(tready)
        return self.now - 1

    def idle(self, count):
        for _ in range(count):
            self.cycle()

    def until(self, cycle):
        while self.now < cycle:
            self.cycle()

    def reset(self, count=4):
        for _ in range(count):
            self.cycle(rst_n=0)

    def tuser_in(self, start, src, lanes):
        p = self.p
        return int(start & 1) | (int(src & 0xFF) << 1) | (int(lanes & ((1 << p.lane_cnt_w) - 1)) << (1 + p.src_w))

    def beat(self, data, start=0, last=0, src=0, lanes=0):
        # data rows are X I, X Q, Y I, Y Q
        self.beat_store.append(np.asarray(data, dtype=np.int64))
        return self.cycle(tvalid=1, tlast=int(last), tuser=self.tuser_in(start, src, lanes),
                          ref=len(self.beat_store) - 1)

    def random_beat(self):
        return self.rng.integers(-512, 512, (4, self.p.lanes))

    def burst(self, sym, src, tlast=True, lanes_field=None, garbage=True, side_noise=True,
              latency=None, tag=None):
        # masked lanes of a partial last beat get random values, and so do the sideband
        # fields that the block must ignore unless side_noise is off
        p = self.p
        sym = np.asarray(sym, dtype=np.int64)
        count = sym.shape[1]
        beats = max(1, -(-count // p.lanes))
        padded = self.rng.integers(-512, 512, (4, beats * p.lanes)) if garbage else \
            np.zeros((4, beats * p.lanes), dtype=np.int64)
        padded[:, :count] = sym
        valid_last = count - (beats - 1) * p.lanes
        if lanes_field is None:
            lanes_field = valid_last if valid_last < p.lanes else int(self.rng.choice([0, p.lanes, p.lanes]))
        first = self.now
        for k in range(beats):
            last = tlast and k == beats - 1
            if k == 0:
                beat_src, lanes = src, (self.rng.integers(0, 1 << p.lane_cnt_w) if side_noise else 0)
            else:
                beat_src = self.rng.integers(0, 256) if side_noise else src
                lanes = self.rng.integers(0, 1 << p.lane_cnt_w) if side_noise else 0
            if last:
                lanes = lanes_field
            self.beat(padded[:, k * p.lanes:(k + 1) * p.lanes], start=int(k == 0), last=last,
                      src=beat_src, lanes=lanes)
        if latency is not None:
            self.latency[first] = latency
        if tag is not None:
            self.tags[first] = tag
        return first

    def stall(self, start, length):
        self.until(start + length)
        for cycle in range(start, start + length):
            self.tready[cycle] = 0

    # apb

    def write(self, cycle, addr, data, strb=0xF, **options):
        op = ApbOp(cycle=cycle, kind="W", addr=ADDR[addr] if isinstance(addr, str) else addr,
                   data=data & 0xFFFFFFFF, strb=strb, **options)
        self.apb.append(op)
        return op

    def read(self, cycle, addr, **options):
        op = ApbOp(cycle=cycle, kind="R", addr=ADDR[addr] if isinstance(addr, str) else addr,
                   **options)
        self.apb.append(op)
        return op

    def write_sync_word(self, cycle, word):
        for k in range(4):
            self.write(cycle, 0x020 + 4 * k, (word >> (32 * k)) & 0xFFFFFFFF)

    def read_counters(self, cycle=None, names=COUNTER_NAMES, **options):
        for name in names:
            self.read(cycle, name, **options)

    def end_checks(self):
        self.read_counters()
        self.read(None, "STATUS")


# signals

def symbols(x, y):
    (xi, xq), (yi, yq) = x, y
    return np.stack([xi, xq, yi, yq])


def signal_burst(channel, count, snr_db=12.0, freq=None, sync_word=None, sync_offset=0, scale=1.0, **kw):
    if freq is None:
        freq = channel.rng.uniform(-3e9, 3e9)
    x, y = channel.burst(count, snr_db, freq, sync_word=sync_word, sync_offset=sync_offset, scale=scale, **kw)
    return symbols(quantize(x), quantize(y)), freq


def noise_burst(channel, count, sigma=128.0):
    return symbols(*channel.noise_int(count, sigma))


def zero_burst(count):
    return np.zeros((4, count), dtype=np.int64)


def random_word(rng):
    return int.from_bytes(rng.bytes(16), "little")


def drain_time(p, start, beats, offset=0):
    return start + p.delay_beats + (offset + 1) * p.sync_span // p.lanes + 48 + beats + 16


def legal_n(p, values):
    return sorted({v for v in values if p.n_min <= v <= p.n_max and v % p.n_step == 0})


def legal_m(p, values):
    return sorted({v for v in values if 1 <= v <= p.m_max})


def settle(p, build, plan, adjust, tries=400):
    # rebuilds until no busy decision sits within MARGIN cycles of its boundary; only the
    # earliest fragile burst moves in a round, because moving it changes every later one
    for _ in range(tries):
        sc = build(plan)
        try:
            return sc, Model(p, sc).run()
        except FragileSchedule as error:
            keys = sorted(sc.tags[t0] for t0 in error.starts if t0 in sc.tags)
            if not keys:
                raise
            adjust(plan, keys[:1])
    raise RuntimeError("scenario did not settle")


def new_channel(seed, name, **kw):
    return Channel(seed, name, **kw)


def plan_scenario(p, seed, name, plan, setup=None, finish=None, adjust=None, step=9):
    # an item may carry writes (after 'pre' idle cycles, followed by 'settle' idle
    # cycles), a gap, a burst ('sym', 'src', 'tlast', 'latency') and stray beats
    def build(items):
        sc = Scenario(p, seed, name)
        if setup:
            setup(sc)
        for key, item in enumerate(items):
            writes = item.get("writes", [])
            if writes:
                sc.idle(item.get("pre", 16))
            for addr, data in writes:
                sc.write(sc.now, addr, data)
            if writes:
                sc.idle(item.get("settle", 24))
            sc.idle(item.get("gap", 0))
            if "sym" in item:
                sc.burst(item["sym"], item["src"], tlast=item.get("tlast", True),
                         latency=item.get("latency"), tag=key)
            for k in range(item.get("stray", 0)):
                sc.beat(sc.random_beat(), last=int(k == item["stray"] - 1), src=int(sc.rng.integers(0, 256)))
        if finish:
            finish(sc)
        return sc

    def longer_gap(items, keys):
        for key in keys:
            items[key]["gap"] = items[key].get("gap", 0) + step

    return settle(p, build, plan, adjust or longer_gap)


def outcome_note(model):
    counts = {}
    for burst in model.bursts:
        kind = "est" if burst.estimated else ("short" if burst.short else "busy")
        counts[kind] = counts.get(kind, 0) + 1
    return "outcomes " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items()))


def longer_predecessor(lanes, beats=3):
    # keeps the gaps and moves a fragile burst by lengthening the one before it from its
    # 'full' symbols, or else by a longer gap
    def adjust(items, keys):
        for key in keys:
            before = key - 1
            while before >= 0 and "sym" not in items[before]:
                before -= 1
            if before >= 0 and "full" in items[before]:
                full = items[before]["full"]
                size = items[before]["sym"].shape[1]
                if size + beats * lanes <= full.shape[1]:
                    items[before]["sym"] = full[:, :size + beats * lanes]
                    continue
            items[key]["gap"] = items[key].get("gap", 0) + 9
    return adjust
