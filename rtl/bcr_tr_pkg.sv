package bcr_tr_pkg;

  import bcr_pkg::*;

  // build parameters
`ifdef BCR_TR_W_MAX
  localparam int TR_W_MAX = `BCR_TR_W_MAX;
`else
  localparam int TR_W_MAX = 128;
`endif
`ifdef BCR_TR_D
  localparam int TR_D = `BCR_TR_D;
`else
  localparam int TR_D = 128;
`endif

  // input beats, two samples a symbol
  localparam int TR_SPB = 2 * LANES;
  localparam int TR_SPB_SHIFT = $clog2(TR_SPB);

  typedef cplx_t [TR_SPB-1:0] tr_lanes_t;

  typedef struct packed {
    tr_lanes_t y;
    tr_lanes_t x;
  } tr_beat_t;

  localparam int TR_BEAT_W = $bits(tr_beat_t);

  // time in symbols, beat and sample indices, all modular
  localparam int TR_TS_W = 32;
  localparam int TR_LANE_SHIFT = $clog2(LANES);
  localparam int TR_BEAT_IDX_W = TR_TS_W - TR_LANE_SHIFT;
  localparam int TR_SAMPLE_W = TR_TS_W + 1;

  // grants
  localparam int TR_LEN_W = 16;
  localparam int TR_HW_W = 8;
  localparam int TR_L_MIN = TR_D;
  localparam int TR_L_MAX = (1 << TR_LEN_W) - 1;
  localparam int TR_W_MIN = 1;
  localparam int TR_GRANTS = 16;
  localparam int TR_GRANT_CNT_W = $clog2(TR_GRANTS + 1);
  localparam int TR_GRANT_LEAD = 2;
  localparam int TR_SPAN_GAP = 3;
  localparam int TR_SPAN_BEFORE = 2;
  localparam int TR_SPAN_AFTER = 4;
  localparam int TR_SEQ_W = 8;

  typedef struct packed {
    logic [TR_HW_W-1:0]  half;
    logic [TR_LEN_W-1:0] len;
    logic [TR_TS_W-1:0]  start;
    logic [SRC_W-1:0]    src;
  } tr_grant_t;

  localparam int TR_GRANT_W = $bits(tr_grant_t);

  // an accepted grant, from the queue to the detector at its span's first beat
  typedef struct packed {
    logic [TR_SEQ_W-1:0]      seq;
    tr_grant_t                grant;
    logic [TR_BEAT_IDX_W-1:0] first_beat;
    logic [TR_BEAT_IDX_W-1:0] last_beat;
  } tr_win_t;

  // settings, captured per window at its span's first beat
  localparam int TR_THR_W = 16;
  localparam int TR_THR_FRAC = 16;
  localparam int TR_THR_RESET = 'h1e00;
  localparam int TR_LEVEL_W = 9;
  localparam int TR_LEVEL_RESET = 128;
  localparam int TR_H_MIN = 1;
  localparam int TR_H_MAX = 8;
  localparam int TR_H_W = 4;
  localparam int TR_H_RESET = 8;
  localparam int TR_PAT_W = 4 * TR_D;
  localparam int TR_PAT_WORDS = TR_D / 8;

  // detection
  localparam int TR_LOOKAHEAD = ceil_div(2 * TR_D - 2, TR_SPB);
  localparam int TR_WIN_BEATS_MAX = ceil_div(4 * TR_W_MAX, TR_SPB);
  localparam int TR_Z_SHIFT = 9;
  localparam int TR_Z_W = 12;
  localparam int TR_ES_W = 12;
  localparam int TR_E_W = TR_ES_W + $clog2(TR_D);
  localparam int TR_C_W = TR_Z_W + 2 + $clog2(TR_D);
  localparam int TR_MET_W = 2 * TR_C_W;
  localparam int TR_FINE_FRAC = 5;
  localparam int TR_FINE_W = TR_FINE_FRAC + 2;

  typedef logic signed [TR_Z_W-1:0] tr_z_t;

  typedef struct packed {
    tr_z_t q;
    tr_z_t i;
  } tr_zc_t;

  typedef struct packed {
    logic [TR_SEQ_W-1:0]          seq;
    tr_grant_t                    grant;
    logic [TR_BEAT_IDX_W-1:0]     last_beat;  // LB of the window
    logic                         found;
    logic [TR_SAMPLE_W-1:0]       peak;
    logic signed [TR_FINE_W-1:0]  fine;
    logic [TR_MET_W-1:0]          metric;
    logic [TR_E_W-1:0]            energy;
    logic [TR_H_W-1:0]            half;
    logic [TR_LEVEL_W-1:0]        level;
  } tr_dec_t;

  // clock tone, one set of sums per input beat
  localparam int TR_TONE_W = 2 * SYM_W + 2 + TR_SPB_SHIFT;
  localparam int TR_TSUM_W = TR_TONE_W + $clog2(2 * TR_H_MAX + 1);
  localparam int TR_NORM_W = 20;
  localparam int TR_ETA = 4096;
  localparam int TR_ETA_FRAC = 12;
  localparam int TR_DET_SHIFT = 21;
  localparam int TR_CORDIC_IN_W = 24;
  localparam int TR_CORDIC_W = 26;
  localparam int TR_K_TRACE = 26;
  localparam int TR_K_TRACE_FRAC = 4;
  localparam int TR_K_WEAK = 16;
  localparam int TR_K_WEAK_FRAC = 16;

  typedef struct packed {
    logic signed [TR_TONE_W-1:0] h12i;
    logic signed [TR_TONE_W-1:0] h12r;
    logic signed [TR_TONE_W-1:0] h22;
    logic signed [TR_TONE_W-1:0] h11;
    logic signed [TR_TONE_W-1:0] s12i;
    logic signed [TR_TONE_W-1:0] s12r;
    logic [TR_TONE_W-1:0]        s22o;
    logic [TR_TONE_W-1:0]        s22e;
    logic [TR_TONE_W-1:0]        s11o;
    logic [TR_TONE_W-1:0]        s11e;
  } tr_tone_t;

  // sampling phase, in 2^-16 symbol
  localparam int TR_PHI_FRAC = 16;
  localparam int TR_PHI_W = TR_PHI_FRAC + 2;

  // gain
  localparam int TR_G_W = 16;
  localparam int TR_G_FRAC = 12;
  localparam int TR_G_UNITY = 1 << TR_G_FRAC;
  localparam int TR_RSQ_IDX_W = 6;
  localparam int TR_RSQ_W = 17;

  // interpolator
  localparam int TR_PH = 64;
  localparam int TR_PH_W = $clog2(TR_PH);
  localparam int TR_TAPS = 8;
  localparam int TR_TAP_BEFORE = 3;
  localparam int TR_COEF_W = 12;
  localparam int TR_COEF_FRAC = 10;
  localparam int TR_CG_W = TR_COEF_W + TR_G_W - TR_G_FRAC + 1;
  localparam int TR_SPAN = 2 * LANES + TR_TAPS - 2;
  localparam int TR_WINDOW = 3 * TR_SPB;
  localparam int TR_SHIFT_MAX = TR_WINDOW - TR_SPAN;
  localparam int TR_SHIFT_W = $clog2(TR_SHIFT_MAX + 1);

  typedef struct packed {
    logic                         last;
    logic                         limit;
    logic signed [TR_PHI_W-1:0]   drift;
    logic [TR_PH_W-1:0]           phase;
    logic [TR_SHIFT_W-1:0]        shift;
  } tr_phase_t;

  // records
  localparam int TR_OFF_FRAC = 8;
  localparam int TR_OFF_W = TR_OFF_FRAC + 10;

  typedef struct packed {
    logic [TR_G_W-1:0]              gain;
    logic [TR_E_W-1:0]              energy;
    logic [TR_MET_W-1:0]            metric;
    logic signed [TR_PHI_FRAC-1:0]  phase;
    logic signed [TR_OFF_W-1:0]     offset;
    logic                           found;
    logic [SRC_W-1:0]               src;
    logic [TR_SEQ_W-1:0]            seq;
  } tr_srec_t;

  typedef struct packed {
    logic                        limit;
    logic signed [TR_PHI_W-1:0]  drift;
    logic [SRC_W-1:0]            src;
    logic [TR_SEQ_W-1:0]         seq;
  } tr_erec_t;

  localparam int TR_SREC_W = 8 * ceil_div($bits(tr_srec_t), 8);
  localparam int TR_EREC_W = 8 * ceil_div($bits(tr_erec_t), 8);

  // per-burst descriptor, timing to interpolator and egress
  typedef struct packed {
    tr_srec_t                 rec;
    logic [TR_BEAT_IDX_W-1:0] first_out;
    logic [TR_LEN_W-1:0]      len;
  } tr_desc_t;

  // per-beat side information, interpolator to egress
  typedef struct packed {
    tr_erec_t              erec;
    tr_srec_t              srec;
    logic [LANE_CNT_W-1:0] lanes;
    logic [SRC_W-1:0]      src;
    logic                  last;
    logic                  first;
  } tr_side_t;

  // events to the registers
  typedef struct packed {
    logic gap;
    logic limit;
    logic not_found;
    logic found;
    logic overlap;
    logic order;
    logic late;
    logic range;
    logic grant;
  } tr_events_t;

  // pipeline budget, cycles counted from the input port
  localparam int TR_DET_PIPE = 14;
  localparam int TR_TONE_PIPE = 6;
  localparam int TR_ENGINE_LAG = TR_WIN_BEATS_MAX + TR_LOOKAHEAD + TR_DET_PIPE + 2;
  localparam int TR_ENGINE_PIPE = 24;
  localparam int TR_DL_CYCLES = TR_ENGINE_LAG + TR_ENGINE_PIPE + 1;
  localparam int TR_INTERP_PIPE = 8;
  localparam int TR_EGRESS_PIPE = 1;
  localparam int TR_LATENCY = TR_DL_CYCLES + TR_INTERP_PIPE + TR_EGRESS_PIPE;
  localparam int TR_LATENCY_MAX = 62;
  localparam int TR_HIST_BEATS = 1 << $clog2(TR_ENGINE_LAG + TR_H_MAX + 2);
  localparam int TR_DESC_DEPTH = 4;
  localparam int TR_PHASE_DEPTH = 1 << $clog2(TR_DL_CYCLES + 3 - TR_ENGINE_LAG);

  // event bits of STATUS and IRQ_EN
  localparam int TR_ST_RANGE = 0;
  localparam int TR_ST_LATE = 1;
  localparam int TR_ST_ORDER = 2;
  localparam int TR_ST_OVERLAP = 3;
  localparam int TR_ST_NOT_FOUND = 4;
  localparam int TR_ST_LIMIT = 5;
  localparam int TR_ST_GAP = 6;
  localparam int TR_STATUS_W = 7;

endpackage
