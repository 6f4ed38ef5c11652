from dataclasses import dataclass

import numpy as np

from params import ls_coef, signed

REASON_NONE, REASON_QUALITY, REASON_SHORT, REASON_BUSY = 0, 1, 2, 3

STATUS_FRAMING, STATUS_TRUNC, STATUS_OVERRUN, STATUS_LOST = 0, 1, 2, 3
STATUS_FALLBACK, STATUS_SYNC_ABSENT, STATUS_SLIP, STATUS_SEQ_ERR = 4, 5, 6, 7

COUNTERS = ["BURSTS_IN", "ESTIMATED", "FB_QUALITY", "FB_SHORT", "FB_BUSY", "NO_STORED",
            "SYNC_ABSENT", "SLIPS", "OVERRUN", "DROPPED", "LOST", "FRAMING", "TRUNCATED"]
COUNTER_BASE = 0x040
OVERRUN_DEPENDENT = {0x018, 0x058, 0x05C, 0x060, 0x064, 0x068}
MASK32 = 0xFFFFFFFF

# events whose timing is left open by the specification are given windows of
# this many cycles either side of their bounds
MARGIN = 8


# a scenario whose expected values the specification does not decide
class ModelError(Exception):
    pass


class FragileSchedule(ModelError):
    def __init__(self, starts):
        super().__init__("busy decisions depend on pipeline depth at t0 = " +
                         ", ".join(str(t) for t in starts[:8]))
        self.starts = starts


# an estimated job whose result would miss the delay line, against the deadline rule's promise
class LateResult(ModelError):
    pass


# fixed-point arithmetic

def sat(values, width):
    return np.minimum(np.maximum(values, -(1 << (width - 1))), (1 << (width - 1)) - 1)


def wrap(values, width):
    mask = (1 << width) - 1
    values = np.asarray(values, dtype=np.int64) & mask
    return np.where(values >> (width - 1), values - (1 << width), values)


def pow4(p, i, q):
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    half = 1 << (p.sq_shift - 1)
    ur = sat((i * i - q * q + half) >> p.sq_shift, p.sq_w)
    ui = sat((2 * i * q + half) >> p.sq_shift, p.sq_w)
    half = 1 << (p.z_shift - 1)
    zr = sat((ur * ur - ui * ui + half) >> p.z_shift, p.z_w)
    zi = sat((2 * ur * ui + half) >> p.z_shift, p.z_w)
    return zr, zi


def cordic(x, y, table, iters, ang_w):
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    negative = x < 0
    x = np.where(negative, -x, x)
    y = np.where(negative, -y, y)
    angle = np.where(negative, 1 << (ang_w - 1), 0).astype(np.int64)
    for i in range(iters):
        dx = y >> i
        dy = x >> i
        down = y < 0
        x, y, angle = (np.where(down, x - dx, x + dx),
                       np.where(down, y + dy, y - dy),
                       np.where(down, angle - table[i], angle + table[i]))
    return wrap(angle, ang_w), x


def lag_sums(zr, zi, m_max):
    # zr, zi are (bursts, 2, length) with zeros past each window
    c0 = (zr * zr + zi * zi).sum(axis=(1, 2))
    lags_re = np.zeros((zr.shape[0], m_max + 1), dtype=np.int64)
    lags_im = np.zeros_like(lags_re)
    for m in range(1, m_max + 1):
        if m >= zr.shape[2]:
            break
        ar, ai = zr[..., m:], zi[..., m:]
        br, bi = zr[..., :-m], zi[..., :-m]
        lags_re[:, m] = (ar * br + ai * bi).sum(axis=(1, 2))
        lags_im[:, m] = (ai * br - ar * bi).sum(axis=(1, 2))
    return c0, lags_re, lags_im


def normalize(p, c0, lags_re, lags_im):
    shifts = np.array([max(0, int(v).bit_length() - (p.cordic_w - 2)) for v in c0], dtype=np.int64)
    c0n = c0 >> shifts
    x = lags_re >> shifts[:, None]
    y = lags_im >> shifts[:, None]
    limit = 1 << (p.cordic_x_w - 1)
    assert np.all(np.abs(x) < limit) and np.all(np.abs(y) < limit)
    return c0n, x, y


def solve(p, phi, m_count):
    coef = [ls_coef(k) for k in range(m_count + 1)]
    big_phi = [0] * (m_count + 1)
    sums = [0] * (m_count + 1)
    for m in range(1, m_count + 1):
        if m == 1:
            big_phi[1] = phi[1]
        else:
            if m == 2:
                pred = 2 * big_phi[1]
            else:
                k = 2 * ((m + 1) // 2) - 2
                slope = (sums[k] * coef[k] + (1 << 31)) >> 32
                pred = m * slope
            big_phi[m] = pred + int(signed(phi[m] - pred, p.ang_w))
        sums[m] = sums[m - 1] + m * big_phi[m]
    est_shift = 32 + 2 - (32 - p.ang_w)
    est = (sums[m_count] * coef[m_count] + (1 << (est_shift - 1))) >> est_shift
    est = max(-(1 << 31), min((1 << 31) - 1, est))
    return est, big_phi


def quality(p, mags, c0n, m_count, thr):
    q_sum = int(sum(int(v) for v in mags[1:m_count + 1]))
    d = (m_count * int(c0n) * p.kq) >> p.kq_frac
    passes = d > 0 and (q_sum << 16) > thr * d
    ratio = min((1 << p.qual_w) - 1, (q_sum << 16) // d) if d > 0 else 0
    return passes, ratio


def estimate_windows(p, windows, m_list, thr_list):
    if not windows:
        return []
    length = max(len(w[0]) for w in windows)
    m_top = max(m_list)
    count = len(windows)
    zr = np.zeros((count, 2, length), dtype=np.int64)
    zi = np.zeros_like(zr)
    for index, (xi, xq, yi, yq) in enumerate(windows):
        size = len(xi)
        zr[index, 0, :size], zi[index, 0, :size] = pow4(p, xi, xq)
        zr[index, 1, :size], zi[index, 1, :size] = pow4(p, yi, yq)
    c0, lags_re, lags_im = lag_sums(zr, zi, m_top)
    c0n, x, y = normalize(p, c0, lags_re, lags_im)
    phi, mag = cordic(x, y, p.atan_table, p.cordic_iters, p.ang_w)
    out = []
    for index in range(count):
        m_count = m_list[index]
        phi_list = [int(v) for v in phi[index]]
        est, _ = solve(p, phi_list, m_count)
        passes, ratio = quality(p, mag[index], c0n[index], m_count, thr_list[index])
        out.append({"est": est, "quality": ratio, "reliable": passes, "c0": int(c0[index]),
                    "phi": phi_list[1:m_count + 1]})
    return out


# output path

def derotate(p, i, q, index):
    cos = p.cos_array[index]
    sin = p.sin_array[index]
    half = 1 << (p.rot_shift - 1)
    out_i = sat((i * cos + q * sin + half) >> p.rot_shift, p.sym_w)
    out_q = sat((q * cos - i * sin + half) >> p.rot_shift, p.sym_w)
    return out_i, out_q


def nco_index(p, count, step):
    k = np.arange(count, dtype=np.int64)
    theta = (k * (step & MASK32)) & MASK32
    return ((theta + (1 << 21)) >> 22) & ((1 << p.lut_idx_w) - 1)


def cpe(p, i, q, half_width):
    # one row per polarization
    i = np.atleast_2d(i)
    q = np.atleast_2d(q)
    count = i.shape[1]
    if count == 0:
        return i, q, [0] * i.shape[0]
    zr, zi = pow4(p, i, q)
    zeros = np.zeros((i.shape[0], 1), dtype=np.int64)
    sum_r = np.concatenate((zeros, np.cumsum(zr, axis=1)), axis=1)
    sum_i = np.concatenate((zeros, np.cumsum(zi, axis=1)), axis=1)
    groups = (count + p.group - 1) // p.group
    k0 = p.group * np.arange(groups)
    low = np.maximum(0, k0 + 3 - half_width)
    high = np.minimum(count - 1, k0 + 3 + half_width)
    s_r = sum_r[:, high + 1] - sum_r[:, low]
    s_i = sum_i[:, high + 1] - sum_i[:, low]
    theta4, _ = cordic(-s_r, -s_i, p.cpe_atan_table, p.cpe_iters, p.pa_w)
    steps = wrap(np.diff(theta4, axis=1), p.pa_w)
    slips = [int(v) for v in np.count_nonzero(np.abs(steps) > p.slip_limit, axis=1)]
    track = (theta4[:, :1] + np.concatenate((zeros, np.cumsum(steps, axis=1)), axis=1)) & ((1 << p.track_w) - 1)
    index = ((track + 8) >> 4) & ((1 << p.lut_idx_w) - 1)
    index = np.repeat(index, p.group, axis=1)[:, :count]
    out_i, out_q = derotate(p, i, q, index)
    return out_i, out_q, slips


def sync_word_symbols(word):
    bits = np.array([(word >> b) & 1 for b in range(128)], dtype=np.int64)
    return 1 - 2 * bits[0::2], 1 - 2 * bits[1::2]


def sync_decide(p, i, q, word, offset, thr):
    first = p.sync_span * offset
    if len(i) < first + p.sync_span:
        return False, 0
    yi = i[first:first + p.sync_span]
    yq = q[first:first + p.sync_span]
    wi, wq = sync_word_symbols(word)
    r_re = int(np.sum(yi * wi + yq * wq))
    r_im = int(np.sum(yq * wi - yi * wq))
    energy = int(np.sum(np.abs(yi) + np.abs(yq)))
    candidates = [r_re, -r_im, -r_re, r_im]
    rot = max(range(4), key=lambda r: (candidates[r], -r))
    if candidates[rot] * 256 > thr * energy:
        return True, rot
    return False, 0


def rotate(p, i, q, rot):
    top = (1 << (p.sym_w - 1)) - 1
    if rot == 1:
        return np.minimum(-q, top), i
    if rot == 2:
        return np.minimum(-i, top), np.minimum(-q, top)
    if rot == 3:
        return q, np.minimum(-i, top)
    return i, q


def correct_burst(p, sym, step, cfg):
    sym = np.asarray(sym, dtype=np.int64)
    index = nco_index(p, sym.shape[1], step)
    i, q = derotate(p, sym[0::2], sym[1::2], index[None, :])
    i, q, slips = cpe(p, i, q, cfg["L"])
    out = []
    decisions = []
    for pol in range(2):
        found, rot = sync_decide(p, i[pol], q[pol], cfg["sync_word"], cfg["S"], cfg["sync_thr"])
        decisions.append((found, rot))
        out.extend(rotate(p, i[pol], q[pol], rot))
    return out, sum(slips), decisions


# registers

class Registers:
    def __init__(self, p):
        self.p = p
        # contents survive reset, but an entry that is not valid reads as zero
        self.table = [0] * 256
        self.reset()

    def reset(self):
        p = self.p
        self.n = p.n_reset
        self.m = p.m_reset
        self.thr = p.thr_reset
        self.cpe_l = p.l_reset
        self.sync_s = 0
        self.sync_thr = p.sync_thr_reset
        self.status = 0
        self.irq_en = 0
        self.staged = [0, 0, 0, 0]
        self.active = 0
        self.counters = {name: 0 for name in COUNTERS}
        self.valid = [False] * 256

    def cfg(self):
        return {"N": self.n, "M": self.m, "thr": self.thr, "L": self.cpe_l, "S": self.sync_s,
                "sync_thr": self.sync_thr, "sync_word": self.active}

    def count(self, name, amount=1):
        self.counters[name] = min(MASK32, self.counters[name] + amount)

    def irq(self):
        return (self.status & self.irq_en) != 0

    def write(self, addr, data, strb=0xF):
        p = self.p
        addr = word_address(addr)
        if strb != 0xF:
            return 1
        if addr == 0x004:
            if data & ~0x3:
                return 1
            if data & 1:
                self.counters = {name: 0 for name in COUNTERS}
            if data & 2:
                self.valid = [False] * 256
            return 0
        if addr == 0x008:
            if data & ~0x007F07FF:
                return 1
            n, m = data & 0x7FF, (data >> 16) & 0x7F
            if n % p.n_step or n < p.n_min or n > p.n_max or m < 1 or m > p.m_max:
                return 1
            self.n, self.m = n, m
            return 0
        if addr == 0x00C:
            if data & ~0xFFFF:
                return 1
            self.thr = data
            return 0
        if addr == 0x010:
            if data & ~0x1F or not p.l_min <= data <= p.l_max:
                return 1
            self.cpe_l = data
            return 0
        if addr == 0x014:
            if data & ~0xFF0F:
                return 1
            self.sync_s, self.sync_thr = data & 0xF, (data >> 8) & 0xFF
            return 0
        if addr == 0x018:
            if data & ~0xFF:
                return 1
            self.status &= ~data
            return 0
        if addr == 0x01C:
            if data & ~0xFF:
                return 1
            self.irq_en = data
            return 0
        if 0x020 <= addr <= 0x02C:
            word = (addr - 0x020) >> 2
            self.staged[word] = data & MASK32
            if word == 3:
                self.active = sum(v << (32 * k) for k, v in enumerate(self.staged))
            return 0
        if 0x400 <= addr <= 0x7FC:
            entry = (addr - 0x400) >> 2
            self.table[entry] = data & MASK32
            self.valid[entry] = True
            return 0
        return 1

    def read(self, addr):
        addr = word_address(addr)
        if addr == 0x000:
            return self.p.id_value, 0
        if addr == 0x004:
            return 0, 0
        if addr == 0x008:
            return self.n | (self.m << 16), 0
        if addr == 0x00C:
            return self.thr, 0
        if addr == 0x010:
            return self.cpe_l, 0
        if addr == 0x014:
            return self.sync_s | (self.sync_thr << 8), 0
        if addr == 0x018:
            return self.status, 0
        if addr == 0x01C:
            return self.irq_en, 0
        if 0x020 <= addr <= 0x02C:
            return self.staged[(addr - 0x020) >> 2], 0
        if COUNTER_BASE <= addr <= COUNTER_BASE + 4 * (len(COUNTERS) - 1):
            return self.counters[COUNTERS[(addr - COUNTER_BASE) >> 2]], 0
        if 0x080 <= addr <= 0x09C:
            base = 32 * ((addr - 0x080) >> 2)
            return sum(1 << b for b in range(32) if self.valid[base + b]), 0
        if 0x400 <= addr <= 0x7FC:
            entry = (addr - 0x400) >> 2
            return (self.table[entry] if self.valid[entry] else 0), 0
        return 0, 1


def word_address(addr):
    # address bits 1:0 are ignored
    return addr & ~3


def register_kind(addr):
    addr = word_address(addr)
    if addr in (0x008, 0x00C):
        return "est_cfg"
    if addr in (0x010, 0x014, 0x02C):
        return "out_cfg"
    if addr == 0x018:
        return "status"
    if addr == 0x004:
        return "ctrl"
    if 0x040 <= addr <= 0x070:
        return "counter"
    if 0x080 <= addr <= 0x09C:
        return "valid"
    if 0x400 <= addr <= 0x7FC:
        return "table"
    return "plain"


# scenario description

@dataclass
class ApbOp:
    cycle: object  # int, or None for 'end'
    kind: str  # 'W' or 'R'
    addr: int
    data: int = 0
    strb: int = 0xF
    allow_x: bool = False
    allow_conflict: bool = False
    expected: object = None
    pslverr: int = 0
    done: int = None


@dataclass
class Burst:
    segment: int
    t0: int
    src: int
    beat_cycles: list
    beat_refs: list
    last_lanes: int
    truncated: bool = False
    end_cycle: int = 0
    cut_by_reset: bool = False
    seq: int = 0
    cfg: dict = None
    symbols: int = 0
    window: int = 0
    window_last: int = 0
    short: bool = False
    admitted: bool = False
    estimated: bool = False
    est: int = 0
    quality: int = 0
    reliable: bool = False
    step: int = 0
    fallback: bool = False
    reason: int = 0
    no_stored: bool = False
    decisions: list = None
    slips: int = 0
    settle: int = 0
    latency_limit: int = -1
    stores: bool = False
    result_push: int = 0
    job_start: int = None
    shape: tuple = None


# ingress framing

def parse_framing(p, sc):
    bursts = []
    framing = []
    truncations = []
    resets = []
    segment = 0
    open_burst = None
    discarding = False
    last_start = None
    in_reset = False
    lane_mask = (1 << p.lane_cnt_w) - 1

    def close(burst, cycle, truncated):
        burst.truncated = truncated
        burst.end_cycle = cycle
        if truncated:
            burst.last_lanes = p.lanes
            truncations.append((cycle, burst))

    for cycle in range(len(sc.rst_n)):
        if not sc.rst_n[cycle]:
            if not in_reset:
                resets.append(cycle)
                if open_burst is not None:
                    open_burst.cut_by_reset = True
                    close(open_burst, cycle, True)
                    truncations.pop()
                in_reset = True
                segment += 1
                open_burst, discarding, last_start = None, False, None
            continue
        in_reset = False
        if not sc.tvalid[cycle]:
            if open_burst is not None:
                close(open_burst, cycle, True)
                open_burst = None
            continue
        user = sc.tuser[cycle]
        start = user & 1
        last = sc.tlast[cycle]
        if start:
            if last_start is not None and cycle - last_start < p.start_spacing:
                framing.append(cycle)
                if open_burst is not None:
                    close(open_burst, cycle, True)
                    open_burst = None
                discarding = not last
                continue
            if open_burst is not None:
                close(open_burst, cycle, True)
            discarding = False
            last_start = cycle
            open_burst = Burst(segment=segment, t0=cycle, src=(user >> 1) & 0xFF,
                               beat_cycles=[], beat_refs=[], last_lanes=p.lanes)
            bursts.append(open_burst)
        elif open_burst is None:
            if discarding:
                discarding = not last
            else:
                framing.append(cycle)
            continue
        open_burst.beat_cycles.append(cycle)
        open_burst.beat_refs.append(sc.beat_ref[cycle])
        if last:
            lanes = (user >> (1 + p.src_w)) & lane_mask
            open_burst.last_lanes = p.lanes if lanes == 0 or lanes > p.lanes else lanes
            close(open_burst, cycle + 1, False)
            open_burst = None
    if open_burst is not None:
        # the testbench idles after the last line, so an open burst ends there
        close(open_burst, len(sc.rst_n), True)
    return bursts, framing, truncations, resets, segment


def burst_symbols(p, sc, burst):
    beats = np.stack([sc.beat_store[ref] for ref in burst.beat_refs]).astype(np.int64)
    count = (len(burst.beat_refs) - 1) * p.lanes + burst.last_lanes
    flat = beats.transpose(1, 0, 2).reshape(4, -1)[:, :count]
    return flat


# estimator schedule

# cycles of the estimator's front and back ends in the deadline rule
DEADLINE_TAIL = 23
OPEN_JOBS = 8

# Cycles of the schedule. Offsets of ctx_tail, end_lag and estimate_hold count from the last
# cycle of a job's last pass, ready_lag, short_free and drop_seen from its window's last beat,
# and drop_end, drop_free and drop_arrive from the drop.
NOMINAL_TIMING = {"slot_slack": 0, "arrive_slack": 0, "ready_lag": 3, "tail": DEADLINE_TAIL,
                  "ctx_tail": 6, "ctx_wait": 2, "stop_ctx": 2, "end_lag": 5, "end_hold": 2,
                  "estimate_hold": 18, "short_free": 4, "job_free": 0, "drop_seen": 1,
                  "check_ahead": 2, "drop_end": 1, "drop_free": 4, "drop_arrive": 1, "head_lag": 0}

# The job behind a waiting job that starts is the oldest waiting job from the cycle after the
# check that starts the job ahead, one cycle before that start (head_lag -1). The model does not
# take that cycle as exact: it sets a drop only when the job's deadline passes before the job
# ahead starts, and it is swept around that start. Every other timing is exact at the ports.
OPEN_TIMING = {"head_lag": range(-1, 2)}
PORT_TIMING = tuple(key for key in NOMINAL_TIMING if key not in OPEN_TIMING)


class ResultOrder:
    # cycle of each result push, in burst order, refused bursts included
    def __init__(self, timing):
        never = -10 ** 9
        self.timing = timing
        self.last_push = [never, never]
        self.last_open = never
        self.last_read = never
        self.last_stores = False

    def push(self, window_last, end=None, ready=None, stores=False):
        r1, r2 = self.last_push
        o1 = self.last_open
        if r2 <= window_last - 2 and o1 <= window_last - 2:
            ready_open = window_last - 1
        else:
            ready_open = max(window_last + 1, r2 + 2, o1 + 1)
        read = max(ready_open, self.last_read + 1)
        # the table read waits a cycle for the estimate that the push before writes
        if read == r1 and self.last_stores:
            read += 1
        cycle = max(read, r1) + 1
        if end is not None:
            cycle = max(cycle, end + self.timing["end_hold"])
        if ready is not None:
            cycle = max(cycle, ready)
        self.last_push = [cycle, r1]
        self.last_open = ready_open
        self.last_read = read
        self.last_stores = stores
        return cycle


def job_shape(p, burst):
    # a job runs its passes over the window it has, and checks its deadline with the full N
    key = (burst.cfg["N"], burst.cfg["M"], burst.window)
    if burst.shape is None or burst.shape[0] != key:
        n, m = burst.cfg["N"], burst.cfg["M"]
        beats = -(-burst.window // p.lanes)
        duration = p.job_cycles(beats * p.lanes, m)
        passes = -(-m // 2)
        burst.shape = (key, (beats, p.job_cycles(n, m), duration, passes, duration // passes))
    return burst.shape[1]


def schedule(p, bursts, timing, pushes=None, starts=None):
    # bursts of one reset segment, in order
    never = -10 ** 9
    slot_free = [never, never]
    corr_free = never
    ctx_free = [never, never]
    arrive_from = never
    wait_from = never
    oldest_from = never
    end_taken = never
    open_until = []
    outcome = []
    results = ResultOrder(timing)
    pushes = [] if pushes is None else pushes
    starts = [] if starts is None else starts

    def open_count(cycle):
        # every job counted here started by the cycle asked about
        return sum(1 for until in open_until if until > cycle)

    def take_end(ready):
        nonlocal end_taken
        end_taken = max(ready, end_taken + 1)
        return end_taken

    for burst in bursts:
        t0 = burst.t0
        wl = burst.window_last
        beats, deadline, duration, passes, pass_len = job_shape(p, burst)
        latest = t0 + p.delay_beats - deadline - timing["tail"]

        slot = min(range(2), key=lambda s: slot_free[s])
        if slot_free[slot] > t0 + timing["slot_slack"]:
            outcome.append(("short" if burst.short else "busy", False))
            pushes.append(results.push(wl))
            starts.append(None)
            continue
        ctx = min(range(2), key=lambda c: ctx_free[c])
        limit = t0 + timing["arrive_slack"]
        # a window of one beat is short at its first beat and starts no job
        on_arrival = beats > 1 and corr_free <= limit and ctx_free[ctx] <= limit and \
            arrive_from <= limit and open_count(limit) < OPEN_JOBS

        if burst.short:
            slot_free[slot] = wl + timing["short_free"]
            taken = take_end(wl + 1)
            if on_arrival:
                # the job stops at the window's last beat
                corr_free = wl + 1
                ctx_free[ctx] = taken + timing["stop_ctx"]
                open_until.append(ctx_free[ctx])
            outcome.append(("short", True))
            pushes.append(results.push(wl, end=taken))
            starts.append(t0 if on_arrival else None)
            continue

        if on_arrival:
            start = t0
        else:
            start = max(wl + timing["ready_lag"], corr_free, ctx_free[ctx] + timing["ctx_wait"],
                        wait_from)
            while open_count(start - timing["ctx_wait"]) >= OPEN_JOBS:
                start += 1

        if start > latest:
            # The oldest waiting job is checked in every cycle from the one after its window's
            # last beat, with its start counted check_ahead cycles on, and dropped at the first
            # miss. A job on arrival is checked at its first beat.
            if on_arrival:
                drop = t0
            else:
                drop = max(latest - timing["check_ahead"] + 1, wl + timing["drop_seen"], oldest_from)
            slot_free[slot] = drop + timing["drop_free"]
            taken = take_end(drop + timing["drop_end"])
            arrive_from = drop + timing["drop_arrive"]
            oldest_from = arrive_from
            wait_from = arrive_from + timing["check_ahead"]
            outcome.append(("busy", True))
            pushes.append(results.push(wl, end=taken))
            starts.append(None)
            continue

        last = start + duration - 1
        oldest_from = start + timing["head_lag"]
        corr_free = last + 1
        ctx_free[ctx] = last + timing["ctx_tail"]
        taken = take_end(last + timing["end_lag"])
        push = results.push(wl, end=taken, ready=last + timing["estimate_hold"], stores=burst.stores)
        pushes.append(push)
        starts.append(start)
        # a job that runs is open until its result is in the NCO's queue
        open_until.append(push + 1)

        # the slot is free 2 cycles after the last pass takes the window's last beat, or 4
        # cycles after the pass of a one-pass job on arrival
        if on_arrival and passes == 1:
            release = start + pass_len + 3
        else:
            release = start + (passes - 1) * pass_len + beats + 1
        slot_free[slot] = release + timing["job_free"]
        outcome.append(("est", True))
    return outcome


def schedule_variants():
    variants = [dict(NOMINAL_TIMING)]
    for key in NOMINAL_TIMING:
        for delta in (-MARGIN, MARGIN):
            timing = dict(NOMINAL_TIMING)
            timing[key] += delta
            variants.append(timing)
    for delta in (-MARGIN, MARGIN):
        variants.append({key: value + delta for key, value in NOMINAL_TIMING.items()})
    # the deadline and the arrival test move together when the front end is longer
    variants.append(dict(NOMINAL_TIMING, arrive_slack=-MARGIN, ready_lag=3 + MARGIN,
                         tail=DEADLINE_TAIL + MARGIN))
    variants.append(dict(NOMINAL_TIMING, arrive_slack=MARGIN, ready_lag=3 - MARGIN,
                         tail=DEADLINE_TAIL - MARGIN))
    return variants


def swept_variants():
    # every offset up to MARGIN, one timing at a time, because a decision that depends on a
    # train of earlier ones can flip at an offset between the bounds and agree at both
    variants = [dict(NOMINAL_TIMING)]
    for delta in range(-MARGIN, MARGIN + 1):
        if delta == 0:
            continue
        for key in NOMINAL_TIMING:
            variants.append(dict(NOMINAL_TIMING, **{key: NOMINAL_TIMING[key] + delta}))
        variants.append({key: value + delta for key, value in NOMINAL_TIMING.items()})
        variants.append(dict(NOMINAL_TIMING, arrive_slack=-delta, ready_lag=3 + delta,
                             tail=DEADLINE_TAIL + delta))
    return variants


def port_variants():
    # the open timings over their ranges, the rest at their nominal values
    variants = [dict(NOMINAL_TIMING)]
    for key, values in OPEN_TIMING.items():
        for value in values:
            timing = dict(NOMINAL_TIMING, **{key: value})
            if timing not in variants:
                variants.append(timing)
    return variants


def robust_schedule(p, bursts, variants=None, pushes=None, starts=None):
    nominal = schedule(p, bursts, NOMINAL_TIMING, pushes, starts)
    fragile = set()
    for timing in (variants or swept_variants())[1:]:
        other = schedule(p, bursts, timing)
        fragile.update(k for k, (a, b) in enumerate(zip(nominal, other)) if a[0] != b[0])
    return nominal, sorted(fragile)


# block model

class Model:
    def __init__(self, p, sc):
        self.p = p
        self.sc = sc
        self.regs = Registers(p)
        self.ambiguous_reads = 0

    def ready(self, cycle):
        return cycle >= len(self.sc.tready) or self.sc.tready[cycle]

    def apb_timing(self, reset_spans):
        done = -1
        for op in self.sc.apb:
            if op.cycle is None:
                continue
            setup = max(op.cycle, done + 1)
            op.done = setup + 1
            for low, high in reset_spans:
                if low <= op.done and setup <= high:
                    raise ModelError(f"APB op at cycle {op.cycle} overlaps reset {low}..{high}")
            done = op.done
        timed = [op for op in self.sc.apb if op.cycle is not None]
        later = [op for op in self.sc.apb if op.cycle is None]
        if any(op.cycle is not None for op in self.sc.apb[len(timed):]):
            raise ModelError("timed APB ops must come before 'end' ops")
        return timed, later

    def run(self):
        p, sc = self.p, self.sc
        bursts, framing, truncations, resets, segments = parse_framing(p, sc)
        reset_spans = []
        for start in resets:
            end = start
            while end + 1 < len(sc.rst_n) and not sc.rst_n[end + 1]:
                end += 1
            reset_spans.append((start, end))
        timed, later = self.apb_timing(reset_spans)
        self.bursts = bursts
        self.resets = resets

        # per-segment sequence numbers and settings at the first beat
        seq_of_segment = {}
        writes = [op for op in timed if op.kind == "W"]
        for burst in bursts:
            seq = seq_of_segment.get(burst.segment, 0)
            burst.seq = seq % (1 << p.seq_w)
            seq_of_segment[burst.segment] = seq + 1
        self.capture_settings(bursts, writes, reset_spans)

        for burst in bursts:
            sym = burst_symbols(p, sc, burst)
            burst.symbols = sym.shape[1]
            burst.window = min(burst.cfg["N"], burst.symbols)
            burst.window_last = burst.t0 + (burst.window - 1) // p.lanes if burst.window else burst.t0
            burst.short = burst.window < p.n_min or burst.window <= 2 * burst.cfg["M"]

        # every window that could be estimated, since the order of results depends on which
        # estimates are stored
        candidates = [b for b in bursts if not b.short]
        results = []
        for first in range(0, len(candidates), 128):
            chunk = candidates[first:first + 128]
            windows = [tuple(burst_symbols(p, sc, b)[:, :b.window]) for b in chunk]
            results += estimate_windows(p, windows, [b.cfg["M"] for b in chunk],
                                        [b.cfg["thr"] for b in chunk])
        for burst, result in zip(candidates, results):
            burst.stores = result["reliable"]

        self.fragile = []
        self.worst_margin = None
        for segment in range(segments + 1):
            members = [b for b in bursts if b.segment == segment]
            # A scenario at the ports takes every timing that the specification fixes as exact.
            # One that names no exact timing is the estimator testbench's, whose stand-in for
            # the ingress keeps every timing open.
            exact = getattr(sc, "exact_timing", ()) or getattr(sc, "exact_deadline", False)
            variants = port_variants() if exact else None
            pushes, starts = [], []
            nominal, fragile = robust_schedule(p, members, variants, pushes, starts)
            for burst, (result, admitted), push, start in zip(members, nominal, pushes, starts):
                burst.admitted = admitted
                burst.estimated = result == "est"
                burst.result_push = push
                burst.job_start = start
            self.fragile.extend(members[k] for k in fragile)
        if self.fragile and not getattr(sc, "allow_fragile", False):
            raise FragileSchedule([b.t0 for b in self.fragile])
        for burst in bursts:
            burst.latency_limit = sc.latency.get(burst.t0, -1)

        # an estimated result is in the NCO's queue one cycle after its push, and at most
        # DELAY_BEATS - 1 cycles after the first beat
        for burst in bursts:
            if not burst.estimated:
                continue
            margin = burst.t0 + p.delay_beats - 2 - burst.result_push
            if self.worst_margin is None or margin < self.worst_margin[0]:
                self.worst_margin = (margin, burst.t0)
            if margin < 0:
                raise LateResult(f"burst at {burst.t0} has its result in the NCO's queue in cycle "
                                 f"{burst.result_push + 1}, {-margin} cycles later than DELAY_BEATS - 1 "
                                 f"cycles after its first beat")

        for burst, result in zip(candidates, results):
            if burst.estimated:
                burst.est = result["est"]
                burst.quality = result["quality"]
                burst.reliable = result["reliable"]

        self.settle_bounds(bursts)
        self.events(bursts, framing, truncations, reset_spans, timed)
        for op in later:
            self.apply_op(op, None, [])
        return self

    def capture_settings(self, bursts, writes, reset_spans):
        p = self.p
        timeline = [(op.done, 1, op) for op in writes] + [(low, 0, None) for low, _ in reset_spans]
        timeline.sort(key=lambda e: (e[0], e[1]))
        regs = Registers(p)
        snapshots = []
        changes = []
        for time, _, op in timeline:
            if op is None:
                regs.reset()
            else:
                old = regs.cfg()
                regs.write(op.addr, op.data, op.strb)
                new = regs.cfg()
                changed = [k for k in old if old[k] != new[k]]
                if changed:
                    changes.append((op, changed))
            snapshots.append((time, regs.cfg()))
        for burst in bursts:
            cfg = Registers(p).cfg()
            for time, snap in snapshots:
                if time >= burst.t0:
                    break
                cfg = snap
            burst.cfg = dict(cfg)

        # a write that changes a setting near a burst start leaves the burst's value open
        est_keys = {"N", "M", "thr"}
        for op, changed in changes:
            segment = sum(1 for low, _ in reset_spans if low <= op.done)
            for burst in bursts:
                if burst.segment != segment:
                    continue
                exact = getattr(self.sc, "exact_capture", False)
                if est_keys & set(changed) and abs(burst.t0 - op.done) < MARGIN and not exact:
                    raise ModelError(f"write to 0x{op.addr:03x} done at {op.done} meets burst at {burst.t0}")
                if set(changed) - est_keys and \
                        op.done - p.delay_beats - 32 - MARGIN < burst.t0 < op.done + MARGIN:
                    raise ModelError(f"write to 0x{op.addr:03x} done at {op.done} meets burst at {burst.t0}")

    def settle_bounds(self, bursts):
        p = self.p
        out = -1
        for burst in bursts:
            hold = (burst.cfg["S"] + 1) * p.sync_span // p.lanes
            base = burst.t0 + p.delay_beats + hold + 48
            for beat in range(len(burst.beat_cycles)):
                out = max(base + beat, out + 1)
                while not self.ready(out):
                    out += 1
            burst.settle = out + 1

    def events(self, bursts, framing, truncations, reset_spans, timed):
        p = self.p
        queue = []
        for burst in bursts:
            queue.append((burst.t0, 0, "start", burst))
            queue.append((burst.t0 + p.delay_beats - 1, 2, "result", burst))
            queue.append((burst.settle, 3, "output", burst))
        for cycle in framing:
            queue.append((cycle, 1, "framing", cycle))
        for cycle, burst in truncations:
            queue.append((cycle, 1, "trunc", burst))
        for low, _ in reset_spans:
            queue.append((low, -1, "reset", None))
        for op in timed:
            queue.append((op.done, 4, "apb", op))
        queue.sort(key=lambda e: (e[0], e[1]))

        # windows in which an event may land, for reads and writes that could meet it
        self.windows = []
        for burst in bursts:
            end_seg = self.segment_end(burst.segment, reset_spans)
            if burst.t0 >= end_seg:
                continue
            self.windows.append((burst.t0 - MARGIN, burst.t0 + MARGIN, "counter", burst))
            pushed = max(burst.t0 + p.delay_beats, burst.result_push + 1)
            self.windows.append((burst.t0 - MARGIN, min(end_seg, pushed + MARGIN), "result", burst))
            self.windows.append((burst.t0 + p.delay_beats - MARGIN, min(end_seg, burst.settle + MARGIN),
                                 "counter", burst))
        for cycle in framing:
            self.windows.append((cycle - MARGIN, cycle + MARGIN, "counter", None))
        for cycle, burst in truncations:
            self.windows.append((cycle - MARGIN, cycle + MARGIN, "counter", burst))

        self.uncertain = set()
        for time, _, kind, item in queue:
            if kind == "reset":
                self.regs.reset()
                self.uncertain = set()
                continue
            if kind == "start":
                if item.t0 < self.segment_end(item.segment, reset_spans):
                    self.regs.count("BURSTS_IN")
            elif kind == "framing":
                self.regs.count("FRAMING")
                self.regs.status |= 1 << STATUS_FRAMING
            elif kind == "trunc":
                if not item.cut_by_reset:
                    self.regs.count("TRUNCATED")
                    self.regs.status |= 1 << STATUS_TRUNC
            elif kind == "result":
                self.result(item, time < self.segment_end(item.segment, reset_spans))
            elif kind == "output":
                if time < self.segment_end(item.segment, reset_spans):
                    self.output_events(item)
            elif kind == "apb":
                self.apply_op(item, time, self.windows)

    @staticmethod
    def segment_end(segment, reset_spans):
        return reset_spans[segment][0] if segment < len(reset_spans) else 10 ** 12

    def result(self, burst, counted):
        p, regs = self.p, self.regs
        src = burst.src
        if src in self.uncertain and not (burst.estimated and burst.reliable):
            raise ModelError(f"burst at {burst.t0} reads table entry {src} after a write that met the hardware")
        if burst.estimated and burst.reliable:
            burst.step = burst.est
            burst.fallback = False
            burst.reason = REASON_NONE
            if counted:
                regs.table[src] = burst.est & MASK32
                regs.valid[src] = True
        else:
            burst.fallback = True
            if burst.short:
                burst.reason = REASON_SHORT
            elif not burst.estimated:
                burst.reason = REASON_BUSY
            else:
                burst.reason = REASON_QUALITY
            if regs.valid[src]:
                burst.step = signed(regs.table[src], 32)
                burst.no_stored = False
            else:
                burst.step = 0
                burst.no_stored = True
        if not burst.estimated:
            burst.est = 0
            burst.quality = 0
        sym = burst_symbols(p, self.sc, burst)
        corrected, slips, decisions = correct_burst(p, sym, burst.step, burst.cfg)
        burst.corrected = corrected
        burst.slips = slips
        burst.decisions = decisions
        if not counted:
            return
        if burst.estimated:
            regs.count("ESTIMATED")
        if burst.fallback:
            regs.status |= 1 << STATUS_FALLBACK
            regs.count({REASON_QUALITY: "FB_QUALITY", REASON_SHORT: "FB_SHORT",
                        REASON_BUSY: "FB_BUSY"}[burst.reason])
            if burst.no_stored:
                regs.count("NO_STORED")

    def output_events(self, burst):
        regs = self.regs
        if burst.cut_by_reset:
            return
        absent = sum(1 for found, _ in burst.decisions if not found)
        if absent:
            regs.count("SYNC_ABSENT", absent)
            regs.status |= 1 << STATUS_SYNC_ABSENT
        slips = min(burst.slips, (1 << self.p.slip_w) - 1)
        if slips:
            regs.count("SLIPS", slips)
            regs.status |= 1 << STATUS_SLIP

    def conflicts(self, op, time, windows):
        kind = register_kind(op.addr)
        if op.kind == "R" and kind == "ctrl":
            return []
        hits = []
        for low, high, wkind, burst in windows:
            if not low <= time <= high:
                continue
            if kind in ("status", "counter") and wkind in ("counter", "result"):
                hits.append(burst)
            elif kind == "ctrl" and op.data & 1 and wkind in ("counter", "result"):
                hits.append(burst)
            elif kind == "ctrl" and op.data & 2 and wkind == "result":
                hits.append(burst)
            elif kind == "valid" and wkind == "result":
                hits.append(burst)
            elif kind == "table" and wkind == "result" and burst is not None and \
                    burst.src == (op.addr - 0x400) >> 2:
                hits.append(burst)
        return hits

    def apply_op(self, op, time, windows):
        regs = self.regs
        hits = self.conflicts(op, time, windows) if time is not None else []
        if op.kind == "W":
            op.pslverr = regs.write(op.addr, op.data, op.strb)
            if hits and not op.pslverr:
                kind = register_kind(op.addr)
                if kind == "table" and op.allow_conflict:
                    self.uncertain.add((op.addr - 0x400) >> 2)
                elif kind in ("table", "ctrl", "status"):
                    raise ModelError(f"write to 0x{op.addr:03x} at {time} meets burst events")
            elif register_kind(op.addr) == "table" and not op.pslverr:
                self.uncertain.discard((op.addr - 0x400) >> 2)
            return
        data, op.pslverr = regs.read(op.addr)
        uncertain = register_kind(op.addr) == "table" and (op.addr - 0x400) >> 2 in self.uncertain
        # drops depend on output timing, and the egress may count sync and slip
        # events only for bursts that keep a beat
        if getattr(self.sc, "mode", "exact") == "overrun" and word_address(op.addr) in OVERRUN_DEPENDENT:
            op.expected = None
            return
        if hits or uncertain:
            if not op.allow_x:
                raise ModelError(f"read of 0x{op.addr:03x} at {time} meets burst events")
            self.ambiguous_reads += 1
            op.expected = None
        else:
            op.expected = data

    # expected output

    def expected_beats(self):
        segments = {}
        for burst in self.bursts:
            beats = segments.setdefault(burst.segment, [])
            beats.extend(self.burst_beats(burst))
        last = max(segments) if segments else 0
        return [segments.get(k, []) for k in range(last + 1)]

    def record(self, burst):
        return {"est": burst.est & MASK32, "step": burst.step & MASK32, "quality": burst.quality,
                "fallback": int(burst.fallback), "reason": burst.reason, "no_stored": int(burst.no_stored),
                "found_x": int(burst.decisions[0][0]), "rot_x": burst.decisions[0][1],
                "found_y": int(burst.decisions[1][0]), "rot_y": burst.decisions[1][1],
                "slips": min(burst.slips, (1 << self.p.slip_w) - 1),
                "bad": int(burst.truncated), "bad_trunc": int(burst.truncated), "bad_overrun": 0}

    def burst_beats(self, burst):
        p = self.p
        count = len(burst.beat_refs)
        sym = np.zeros((4, count * p.lanes), dtype=np.int64)
        for k in range(4):
            sym[k, :burst.symbols] = burst.corrected[k]
        sym = sym.reshape(4, count, p.lanes).transpose(1, 0, 2)
        fields = {"src": burst.src, "seq": burst.seq, "first": 0, "lanes": p.lanes}
        middle = p.pack_tuser_out(fields)
        first = p.pack_tuser_out(dict(fields, first=1))
        beats = [(0, first if beat == 0 else middle, sym[beat]) for beat in range(count - 1)]
        fields.update(self.record(burst), first=int(count == 1), lanes=burst.last_lanes)
        beats.append((1, p.pack_tuser_out(fields), sym[count - 1]))
        return beats
