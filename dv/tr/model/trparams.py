import math
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


def clog2(value):
    return (value - 1).bit_length() if value > 1 else 0


def ceil_div(a, b):
    return (a + b - 1) // b


BUILDS = {
    "prod": dict(lanes=64, w_max=128, d=128),
    "l16": dict(lanes=16, w_max=32, d=32),
    "w32": dict(lanes=64, w_max=32, d=128),
    "d32": dict(lanes=64, w_max=128, d=32),
}

ATAN_W = 24


class TrParams:
    def __init__(self, lanes=64, w_max=128, d=128):
        self.lanes = lanes
        self.w_max = w_max
        self.d = d

        # bcr_pkg
        self.sym_w = 10
        self.src_w = 8
        self.lane_cnt_w = clog2(lanes + 1)
        self.beat_w = 2 * lanes * 2 * self.sym_w
        self.tuser_in_w = self.lane_cnt_w + self.src_w + 1
        self.ang_w = ATAN_W
        self.cordic_iters = 16
        self.atan_table = [int(math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << ATAN_W) + 0.5))
                           for i in range(self.cordic_iters)]

        # input beats
        self.spb = 2 * lanes
        self.spb_shift = clog2(self.spb)
        self.tr_beat_w = 2 * self.spb * 2 * self.sym_w

        # time
        self.ts_w = 32
        self.lane_shift = clog2(lanes)
        self.beat_idx_w = self.ts_w - self.lane_shift
        self.sample_w = self.ts_w + 1

        # grants
        self.len_w = 16
        self.hw_w = 8
        self.l_min = d
        self.l_max = (1 << self.len_w) - 1
        self.w_min = 1
        self.grants = 16
        self.grant_lead = 2
        self.span_gap = 3
        self.span_before = 2
        self.span_after = 4
        self.seq_w = 8
        self.grant_w = self.hw_w + self.len_w + self.ts_w + self.src_w

        # settings
        self.thr_w = 16
        self.thr_frac = 16
        self.thr_reset = 0x1E00
        self.level_w = 9
        self.level_reset = 128
        self.h_min = 1
        self.h_max = 8
        self.h_w = 4
        self.h_reset = 8
        self.pat_w = 4 * d
        self.pat_words = d // 8

        # detection
        self.lookahead = ceil_div(2 * d - 2, self.spb)
        self.win_beats_max = ceil_div(4 * w_max, self.spb)
        self.z_shift = 9
        self.z_w = 12
        self.es_w = 12
        self.e_w = self.es_w + clog2(d)
        self.c_w = self.z_w + 2 + clog2(d)
        self.met_w = 2 * self.c_w
        self.fine_frac = 5
        self.fine_w = self.fine_frac + 2

        # clock tone
        self.tone_w = 2 * self.sym_w + 2 + self.spb_shift
        self.tsum_w = self.tone_w + clog2(2 * self.h_max + 1)
        self.norm_w = 20
        self.eta = 4096
        self.eta_frac = 12
        self.det_shift = 21
        self.cordic_in_w = 24
        self.cordic_w = 26
        self.k_trace = 26
        self.k_trace_frac = 4
        self.k_weak = 16
        self.k_weak_frac = 16

        # phase
        self.phi_frac = 16
        self.phi_w = self.phi_frac + 2

        # gain
        self.g_w = 16
        self.g_frac = 12
        self.g_unity = 1 << self.g_frac
        self.rsq_idx_w = 6
        self.rsq_w = 17

        # interpolator
        self.ph = 64
        self.ph_w = clog2(self.ph)
        self.taps = 8
        self.tap_before = 3
        self.coef_w = 12
        self.coef_frac = 10
        self.cg_w = self.coef_w + self.g_w - self.g_frac + 1
        self.span = 2 * lanes + self.taps - 2
        self.window = 3 * self.spb
        self.shift_max = self.window - self.span
        self.shift_w = clog2(self.shift_max + 1)

        # records, seq lowest
        self.off_frac = 8
        self.off_w = self.off_frac + 10
        self.srec_fields = [("seq", self.seq_w), ("src", self.src_w), ("found", 1),
                            ("offset", self.off_w), ("phase", self.phi_frac),
                            ("metric", self.met_w), ("energy", self.e_w), ("gain", self.g_w)]
        self.erec_fields = [("seq", self.seq_w), ("src", self.src_w), ("drift", self.phi_w),
                            ("limit", 1)]
        self.srec_w = 8 * ceil_div(sum(w for _, w in self.srec_fields), 8)
        self.erec_w = 8 * ceil_div(sum(w for _, w in self.erec_fields), 8)

        # pipeline budget
        self.det_pipe = 14
        self.tone_pipe = 6
        self.engine_lag = self.win_beats_max + self.lookahead + self.det_pipe + 2
        self.engine_pipe = 24
        self.dl_cycles = self.engine_lag + self.engine_pipe + 1
        self.interp_pipe = 8
        self.egress_pipe = 1
        self.latency = self.dl_cycles + self.interp_pipe + self.egress_pipe
        self.latency_max = 62
        self.hist_beats = 1 << clog2(self.engine_lag + self.h_max + 2)
        self.desc_depth = 4
        self.phase_depth = 1 << clog2(self.dl_cycles + 3 - self.engine_lag)

        # status bits
        self.st_bits = ["range", "late", "order", "overlap", "not_found", "limit", "gap"]
        self.status_w = 7

        # registers
        self.id_value = 0x42540001

    # package names of the mirrored constants
    def pkg_values(self):
        names = {
            "TR_W_MAX": self.w_max, "TR_D": self.d, "TR_SPB": self.spb, "TR_SPB_SHIFT": self.spb_shift,
            "TR_BEAT_W": self.tr_beat_w, "TR_TS_W": self.ts_w, "TR_LANE_SHIFT": self.lane_shift,
            "TR_BEAT_IDX_W": self.beat_idx_w, "TR_SAMPLE_W": self.sample_w, "TR_LEN_W": self.len_w,
            "TR_HW_W": self.hw_w, "TR_L_MIN": self.l_min, "TR_L_MAX": self.l_max,
            "TR_W_MIN": self.w_min, "TR_GRANTS": self.grants, "TR_GRANT_LEAD": self.grant_lead,
            "TR_SPAN_GAP": self.span_gap, "TR_SPAN_BEFORE": self.span_before,
            "TR_SPAN_AFTER": self.span_after, "TR_SEQ_W": self.seq_w, "TR_GRANT_W": self.grant_w,
            "TR_THR_W": self.thr_w, "TR_THR_FRAC": self.thr_frac, "TR_THR_RESET": self.thr_reset,
            "TR_LEVEL_W": self.level_w, "TR_LEVEL_RESET": self.level_reset, "TR_H_MIN": self.h_min,
            "TR_H_MAX": self.h_max, "TR_H_W": self.h_w, "TR_H_RESET": self.h_reset,
            "TR_PAT_W": self.pat_w, "TR_PAT_WORDS": self.pat_words, "TR_LOOKAHEAD": self.lookahead,
            "TR_WIN_BEATS_MAX": self.win_beats_max, "TR_Z_SHIFT": self.z_shift, "TR_Z_W": self.z_w,
            "TR_ES_W": self.es_w, "TR_E_W": self.e_w, "TR_C_W": self.c_w, "TR_MET_W": self.met_w,
            "TR_FINE_FRAC": self.fine_frac, "TR_FINE_W": self.fine_w, "TR_TONE_W": self.tone_w,
            "TR_TSUM_W": self.tsum_w, "TR_NORM_W": self.norm_w, "TR_ETA": self.eta,
            "TR_ETA_FRAC": self.eta_frac, "TR_DET_SHIFT": self.det_shift,
            "TR_CORDIC_IN_W": self.cordic_in_w, "TR_CORDIC_W": self.cordic_w,
            "TR_K_TRACE": self.k_trace, "TR_K_TRACE_FRAC": self.k_trace_frac,
            "TR_K_WEAK": self.k_weak, "TR_K_WEAK_FRAC": self.k_weak_frac,
            "TR_PHI_FRAC": self.phi_frac, "TR_PHI_W": self.phi_w, "TR_G_W": self.g_w,
            "TR_G_FRAC": self.g_frac, "TR_G_UNITY": self.g_unity, "TR_RSQ_IDX_W": self.rsq_idx_w,
            "TR_RSQ_W": self.rsq_w, "TR_PH": self.ph, "TR_PH_W": self.ph_w, "TR_TAPS": self.taps,
            "TR_TAP_BEFORE": self.tap_before, "TR_COEF_W": self.coef_w,
            "TR_COEF_FRAC": self.coef_frac, "TR_CG_W": self.cg_w, "TR_SPAN": self.span,
            "TR_WINDOW": self.window, "TR_SHIFT_MAX": self.shift_max, "TR_SHIFT_W": self.shift_w,
            "TR_OFF_FRAC": self.off_frac, "TR_OFF_W": self.off_w, "TR_SREC_W": self.srec_w,
            "TR_EREC_W": self.erec_w, "TR_DET_PIPE": self.det_pipe, "TR_TONE_PIPE": self.tone_pipe,
            "TR_ENGINE_LAG": self.engine_lag, "TR_ENGINE_PIPE": self.engine_pipe,
            "TR_DL_CYCLES": self.dl_cycles, "TR_INTERP_PIPE": self.interp_pipe,
            "TR_EGRESS_PIPE": self.egress_pipe, "TR_LATENCY": self.latency,
            "TR_LATENCY_MAX": self.latency_max, "TR_HIST_BEATS": self.hist_beats,
            "TR_DESC_DEPTH": self.desc_depth, "TR_PHASE_DEPTH": self.phase_depth,
            "TR_STATUS_W": self.status_w, "TR_GRANT_CNT_W": clog2(self.grants + 1),
        }
        for bit, name in enumerate(self.st_bits):
            names["TR_ST_" + name.upper()] = bit
        return names

    def params_value(self):
        return self.lanes | (self.w_max << 8) | (self.d << 16)

    # packing
    @staticmethod
    def pack(fields_spec, fields):
        value, pos = 0, 0
        for name, width in fields_spec:
            value |= (int(fields.get(name, 0)) & ((1 << width) - 1)) << pos
            pos += width
        return value

    @staticmethod
    def unpack(fields_spec, value):
        fields, pos = {}, 0
        for name, width in fields_spec:
            fields[name] = (value >> pos) & ((1 << width) - 1)
            pos += width
        return fields

    def pack_srec(self, fields):
        return self.pack(self.srec_fields, fields)

    def pack_erec(self, fields):
        return self.pack(self.erec_fields, fields)

    def pack_tuser(self, start, src, lanes):
        return (start & 1) | ((src & 0xFF) << 1) | ((lanes & ((1 << self.lane_cnt_w) - 1)) << (1 + self.src_w))

    def pack_grant(self, src, start, length, half):
        return ((src & 0xFF) | ((start & 0xFFFFFFFF) << 8) | ((length & 0xFFFF) << 40)
                | ((half & 0xFF) << 56))


def build(name):
    return TrParams(**BUILDS[name])


# package parser, for the mirror check

def _eval_expr(text, env):
    expr = text.strip()
    expr = re.sub(r"\$clog2\(", "clog2(", expr)
    expr = re.sub(r"(\d+)?'h([0-9a-fA-F_]+)", lambda m: str(int(m.group(2).replace("_", ""), 16)), expr)
    expr = re.sub(r"`(\w+)", lambda m: str(env["`" + m.group(1)]), expr)
    expr = expr.replace("/", "//")
    scope = dict(env)
    scope.update(clog2=clog2, ceil_div=ceil_div, max2=max)
    return eval(expr, {"__builtins__": {}}, scope)


def parse_package(lanes, w_max, d, path=None):
    """localparams of bcr_tr_pkg for a build, with $bits of the packed structs"""
    path = path or ROOT / "rtl" / "bcr_tr_pkg.sv"
    text = path.read_text()
    defines = {"`BCR_TR_W_MAX": w_max, "`BCR_TR_D": d}
    env = {"LANES": lanes, "SYM_W": 10, "SRC_W": 8, "LANE_CNT_W": clog2(lanes + 1)}
    env["BEAT_W"] = 2 * lanes * 20
    widths = {"cplx_t": 20, "tr_lanes_t": None}
    result = {}

    # ifdef blocks: take the defined branch
    lines = text.splitlines()
    out, stack = [], []
    for line in lines:
        s = line.strip()
        m = re.match(r"`ifdef\s+(\w+)", s)
        if m:
            stack.append(("`" + m.group(1)) in defines)
            continue
        if s == "`else":
            stack[-1] = not stack[-1]
            continue
        if s == "`endif":
            stack.pop()
            continue
        if all(stack):
            out.append(s)
    body = "\n".join(out)

    struct_re = re.compile(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
    pos = 0
    items = []
    for m in re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", body):
        items.append((m.start(), "param", m))
    for m in struct_re.finditer(body):
        items.append((m.start(), "struct", m))
    for m in re.finditer(r"typedef\s+(logic\s+signed|logic)\s*\[([^\]]+)-1:0\]\s*(\w+)\s*;", body):
        items.append((m.start(), "logic", m))
    for m in re.finditer(r"typedef\s+cplx_t\s*\[([^\]]+)-1:0\]\s*(\w+)\s*;", body):
        items.append((m.start(), "lanes", m))
    items.sort(key=lambda item: item[0])
    del pos

    def field_width(decl):
        decl = decl.strip()
        m = re.match(r"logic\s+(signed\s+)?\[([^\]]+)-1:0\]\s*\w+$", decl)
        if m:
            return _eval_expr(m.group(2), env)
        m = re.match(r"logic\s+\w+$", decl)
        if m:
            return 1
        m = re.match(r"(\w+)\s+\w+$", decl)
        if m and m.group(1) in widths:
            return widths[m.group(1)]
        raise ValueError(f"unparsed field: {decl}")

    for _, kind, m in items:
        if kind == "param":
            name, expr = m.group(1), m.group(2)
            expr = re.sub(r"\$bits\((\w+)\)", lambda b: str(widths[b.group(1)]), expr)
            env[name] = _eval_expr(expr, {**env, **defines})
            result[name] = env[name]
        elif kind == "struct":
            total = 0
            for decl in m.group(1).split(";"):
                decl = re.sub(r"//.*", "", decl).strip()
                if decl:
                    total += field_width(decl)
            widths[m.group(2)] = total
        elif kind == "logic":
            widths[m.group(3)] = _eval_expr(m.group(2), env)
        elif kind == "lanes":
            widths[m.group(2)] = 20 * _eval_expr(m.group(1), env)
    result["_widths"] = widths
    return result
