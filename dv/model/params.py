import math
from dataclasses import dataclass, field

import numpy as np


def clog2(value):
    return (value - 1).bit_length() if value > 1 else 0


def ceil_div(a, b):
    return (a + b - 1) // b


def round_half_up(value):
    return int(math.floor(value + 0.5))


def ls_coef(k):
    sum_sq = k * (k + 1) * (2 * k + 1) // 6
    if sum_sq == 0:
        return 0
    return ((1 << 32) + sum_sq // 2) // sum_sq


@dataclass
class Params:
    lanes: int = 64
    n_max: int = 1024
    m_max: int = 16

    # fixed by the specification
    sym_w: int = 10
    src_w: int = 8
    sync_span: int = 64
    group: int = 8
    start_spacing: int = 3
    n_min: int = 256
    n_step: int = 64
    thr_reset: int = 0x0F5C
    l_reset: int = 8
    l_min: int = 4
    l_max: int = 16
    s_max: int = 15
    sync_thr_reset: int = 0x80
    solve_pass_min: int = 6
    delay_margin: int = 32
    sync_lat: int = 6
    stall_max: int = 32
    rd_pipe: int = 2
    sq_shift: int = 8
    sq_w: int = 12
    z_shift: int = 7
    z_w: int = 12
    ang_w: int = 24
    cordic_w: int = 20
    cordic_iters: int = 16
    kq: int = 26981
    kq_frac: int = 14
    qual_w: int = 16
    lut_idx_w: int = 10
    lut_amp: int = 2047
    rot_shift: int = 11
    cpe_iters: int = 12
    pa_w: int = 12
    slip_w: int = 8
    id_block: int = 0x424352
    id_major: int = 1
    id_minor: int = 0
    baud: float = 30.72e9

    atan_table: list = field(init=False)
    cpe_atan_table: list = field(init=False)
    cos_table: list = field(init=False)
    sin_table: list = field(init=False)

    def __post_init__(self):
        lanes, n_max, m_max = self.lanes, self.n_max, self.m_max
        assert lanes % self.group == 0 and n_max % lanes == 0
        self.id_value = (self.id_block << 8) | (self.id_major << 4) | self.id_minor
        self.lane_cnt_w = clog2(lanes + 1)
        self.n_w = clog2(n_max + 1)
        self.m_w = clog2(m_max + 1)
        self.n_reset = 512 if n_max >= 512 else n_max
        self.m_reset = 16 if m_max >= 16 else m_max
        self.passes_max = ceil_div(m_max, 2)
        self.pass_cycles_max = max(n_max // lanes, self.solve_pass_min)
        self.delay_beats = self.passes_max * self.pass_cycles_max + self.delay_margin
        bursts_in_line = ceil_div(self.delay_beats, self.start_spacing)
        self.queue_depth = 1 << clog2(bursts_in_line + 8)
        self.sync_wait = (self.s_max + 1) * self.sync_span // lanes
        buf_need = self.sync_wait + self.sync_lat + self.stall_max + self.rd_pipe + 1
        self.buf_depth = 1 << clog2(buf_need)
        self.seq_w = max(8, clog2(self.queue_depth + self.buf_depth) + 1)
        self.cordic_x_w = self.cordic_w + 2
        self.slip_limit = 3 << (self.pa_w - 3)
        self.track_w = self.pa_w + 2

        self.tuser_in_w = self.lane_cnt_w + self.src_w + 1
        self.beat_w = 2 * lanes * 2 * self.sym_w
        record_w = 32 + 32 + self.qual_w + 1 + 2 + 1 + 1 + 2 + 1 + 2 + self.slip_w + 3
        self.tuser_out_raw_w = self.src_w + self.seq_w + 1 + self.lane_cnt_w + record_w
        self.tuser_out_w = 8 * ceil_div(self.tuser_out_raw_w, 8)

        self.atan_table = [round_half_up(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << self.ang_w))
                           for i in range(24)]
        self.cpe_atan_table = [round_half_up(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << self.pa_w))
                               for i in range(self.cpe_iters)]
        size = 1 << self.lut_idx_w
        self.cos_table = [round_half_up(self.lut_amp * math.cos(2 * math.pi * k / size)) for k in range(size)]
        self.sin_table = [round_half_up(self.lut_amp * math.sin(2 * math.pi * k / size)) for k in range(size)]
        self.cos_array = np.array(self.cos_table, dtype=np.int64)
        self.sin_array = np.array(self.sin_table, dtype=np.int64)

    def pass_cycles(self, n):
        return max(n // self.lanes, self.solve_pass_min)

    def job_cycles(self, n, m):
        return ceil_div(m, 2) * self.pass_cycles(n)

    def tuser_fields(self):
        # (name, width) from bit 0 upwards
        return [
            ("src", self.src_w), ("seq", self.seq_w), ("first", 1), ("lanes", self.lane_cnt_w),
            ("est", 32), ("step", 32), ("quality", self.qual_w), ("fallback", 1), ("reason", 2),
            ("no_stored", 1), ("found_x", 1), ("rot_x", 2), ("found_y", 1), ("rot_y", 2),
            ("slips", self.slip_w), ("bad", 1), ("bad_trunc", 1), ("bad_overrun", 1),
        ]

    def pack_tuser_out(self, fields):
        value, pos = 0, 0
        for name, width in self.tuser_fields():
            value |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << pos
            pos += width
        return value

    def unpack_tuser_out(self, value):
        fields, pos = {}, 0
        for name, width in self.tuser_fields():
            fields[name] = (value >> pos) & ((1 << width) - 1)
            pos += width
        return fields

    def meta(self):
        return {"lanes": self.lanes, "n_max": self.n_max, "m_max": self.m_max,
                "seq_w": self.seq_w, "lane_cnt_w": self.lane_cnt_w, "delay_beats": self.delay_beats,
                "tuser_out_w": self.tuser_out_w, "baud": self.baud}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value
