import sys
from pathlib import Path

# the carrier recovery model goes last on the path, so that modules of this folder with
# the same name (channel, selfcheck) keep their place
_CR_MODEL = str(Path(__file__).resolve().parents[2] / "model")
if _CR_MODEL not in sys.path:
    sys.path.append(_CR_MODEL)

from params import Params as CrParams, ceil_div, clog2  # noqa: E402


class EqParams:
    def __init__(self, lanes=64, ntaps=7, t_max=512, m_max=16):
        assert ntaps % 2 == 1 and t_max % lanes == 0 and t_max % 64 == 0
        self.lanes = lanes
        self.ntaps = ntaps
        self.t_max = t_max
        self.m_max = m_max
        self.eq_m_max = m_max

        # bcr_pkg
        self.sym_w = 10
        self.src_w = 8
        self.srcs = 1 << self.src_w
        self.lane_cnt_w = clog2(lanes + 1)
        self.start_spacing = 3
        self.est_w = 32
        self.ang_w = 24
        self.cordic_w = 20
        self.cordic_x_w = self.cordic_w + 2
        self.cordic_iters = 16
        self.beat_w = 2 * lanes * 2 * self.sym_w
        self.tuser_in_w = self.lane_cnt_w + self.src_w + 1

        # taps and matrix
        self.half = (ntaps - 1) // 2
        self.tribs = 4
        self.dim = self.tribs * ntaps
        self.dim_w = clog2(self.dim + 1)
        self.ntaps_all = self.tribs * self.tribs * ntaps
        self.w_tap = 12
        self.tap_frac = 9
        self.set_w = self.ntaps_all * self.w_tap
        self.tap_words = ceil_div(self.set_w, 32)

        # training
        self.t_min = 64
        self.t_step = 64
        self.t_w = clog2(t_max + 1)
        self.eq_m_w = clog2(m_max + 1)
        self.tb_max = t_max // lanes
        self.tb_w = max(1, clog2(self.tb_max + 1))
        self.beat_idx_w = max(1, clog2(self.tb_max))
        self.ref_w = 4
        self.train_words = t_max // 8
        self.bank_w = t_max * self.ref_w
        self.amp_w = 8
        self.lambda_w = 20
        self.eq_thr_w = 16
        self.eq_slots = 2
        self.eq_slot_w = 1

        # reset values
        self.t_reset = 512 if t_max >= 512 else t_max
        self.eq_m_reset = 16 if m_max >= 16 else m_max
        self.amp_reset = 128
        self.lambda_reset = 4096
        self.eq_thr_reset = 0x8000

        # correlation engine
        self.corr_par = 16
        self.eq_macs = self.corr_par * lanes
        self.r_corrs = 10 + 16 * (ntaps - 1)
        self.r_sweeps = ceil_div(self.r_corrs, self.corr_par)
        self.p_corrs = self.dim * self.tribs
        self.p_sweeps = ceil_div(self.p_corrs, self.corr_par)
        self.passes_eq_max = ceil_div(m_max, 2)
        self.sweep_w = clog2(max(self.r_sweeps, self.passes_eq_max, self.p_sweeps) + 1)

        # sums
        self.r_w = 2 * self.sym_w + clog2(t_max) + 1
        self.p_w = 2 * self.sym_w + clog2(t_max) + 1
        self.et_w = 2 * self.sym_w + clog2(4 * t_max)
        self.foe_acc_w = 2 * self.sym_w + 4 + clog2(t_max)
        self.foe_c0_w = 2 * self.sym_w + 2 + clog2(t_max)

        # elimination
        self.gj_w = 18
        self.gj_prod_w = 2 * self.gj_w + 1
        self.recip_w = self.gj_w
        self.gj_shift_w = 6
        self.s_w = self.gj_w + self.p_w + clog2(self.dim)
        self.f_w = self.w_tap + self.p_w + clog2(self.dim * self.tribs) + 1
        self.qual_eq_w = 16
        self.nb_w = clog2(self.gj_w)

        # job schedule
        self.r_lat = 6
        self.foe_lat = 20
        self.foe_pass_min = 6
        self.gj_init = 2
        self.pivot_cycles = 3
        self.gj_back = 12
        self.gj_lat = self.gj_init + self.dim * self.pivot_cycles + self.gj_back
        self.p_lat = 6
        self.w_lat = 36
        self.rd_lat = 2
        self.eligible_lat = 4
        self.dec_lead = 4
        self.set_lead = 2
        self.eq_delay_margin = 16

        self.acq_max = self.acq_cycles(t_max, m_max)
        self.acq_w = clog2(self.acq_max + 1)
        self.eq_delay_beats = self.tb_max + self.eligible_lat + self.acq_max + self.dec_lead + \
            self.eq_delay_margin
        self.eq_delay_limit = self.eq_delay_beats - self.dec_lead
        self.eq_ts_w = clog2(self.eq_delay_beats) + 2
        self.eq_delay_prod_max = 256
        self.delay_beats = self.eq_delay_beats
        self.delay_limit = self.eq_delay_limit

        # output side
        self.fir_pipe = 4
        self.eq_latency = self.eq_delay_beats + self.fir_pipe
        self.latency = self.eq_latency

        # queues and sequence numbers
        self.eq_bursts_in_line = ceil_div(self.eq_delay_beats, self.start_spacing)
        self.eq_queue_depth = 1 << clog2(self.eq_bursts_in_line + 8)
        self.eq_seq_w = max(8, clog2(self.eq_queue_depth) + 1)
        self.seq_w = self.eq_seq_w
        self.set_buf = 2

        # burst record, seq lowest
        self.rec_fields = [("seq", self.seq_w), ("src", self.src_w), ("reason", 2), ("kind", 2),
                           ("quality", self.qual_eq_w), ("step", self.est_w)]
        rec_bits = sum(width for _, width in self.rec_fields)
        self.eq_rec_w = 8 * ceil_div(rec_bits, 8)
        self.rec_w = self.eq_rec_w

        # tables of the carrier recovery
        cr = CrParams()
        self.atan_table = cr.atan_table
        self.cos_table = cr.cos_table
        self.sin_table = cr.sin_table
        self.cos_array = cr.cos_array
        self.sin_array = cr.sin_array
        self.lut_idx_w = cr.lut_idx_w

        # registers
        self.id_value = 0x42450100

    def tb(self, t):
        return t // self.lanes

    def foe_cycles(self, t, m):
        tb = t // self.lanes
        return tb + max(tb, self.foe_pass_min) * (ceil_div(m, 2) - 1) + self.foe_lat

    def acq_cycles(self, t, m):
        tb = t // self.lanes
        passes = ceil_div(m, 2)
        gj_path = tb * self.r_sweeps + self.r_lat + self.gj_lat
        p_start = max(tb * self.r_sweeps, self.foe_cycles(t, m))
        p_path = p_start + tb * self.p_sweeps + self.p_lat
        return max(gj_path, p_path) + self.w_lat

    def r_index(self, a, b, l):
        if l == 0:
            lo, hi = min(a, b), max(a, b)
            return lo * self.tribs - lo * (lo - 1) // 2 + (hi - lo)
        return 10 + (l - 1) * 16 + a * self.tribs + b

    def p_index(self, a, n, c):
        return (a * self.ntaps + n) * self.tribs + c

    def tap_index(self, c, a, n):
        return (c * self.tribs + a) * self.ntaps + n

    def params_value(self):
        return self.lanes | (self.ntaps << 8) | ((self.t_max // 64) << 16) | (self.m_max << 24)

    def pack_record(self, fields):
        value, pos = 0, 0
        for name, width in self.rec_fields:
            value |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << pos
            pos += width
        return value

    def unpack_record(self, value):
        fields, pos = {}, 0
        for name, width in self.rec_fields:
            fields[name] = (value >> pos) & ((1 << width) - 1)
            pos += width
        return fields

    def pack_tuser(self, start, src, lanes):
        return (start & 1) | ((src & 0xFF) << 1) | ((lanes & ((1 << self.lane_cnt_w) - 1)) << (1 + self.src_w))

    def unpack_tuser(self, value):
        return value & 1, (value >> 1) & 0xFF, (value >> (1 + self.src_w)) & ((1 << self.lane_cnt_w) - 1)
