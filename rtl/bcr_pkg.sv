package bcr_pkg;

  // build parameters
`ifdef BCR_LANES
  localparam int LANES = `BCR_LANES;
`else
  localparam int LANES = 64;
`endif
`ifdef BCR_N_MAX
  localparam int N_MAX = `BCR_N_MAX;
`else
  localparam int N_MAX = 1024;
`endif
`ifdef BCR_M_MAX
  localparam int M_MAX = `BCR_M_MAX;
`else
  localparam int M_MAX = 16;
`endif

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  // value clamped to the range of a signed number of width bits
  function automatic longint saturate(input longint value, input int width);
    longint high;
    high = (longint'(1) << (width - 1)) - 1;
    if (value > high) begin
      return high;
    end
    if (value < -high - 1) begin
      return -high - 1;
    end
    return value;
  endfunction

  // symbols and framing
  localparam int SYM_W = 10;
  localparam int SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam int SYM_MIN = -(1 << (SYM_W - 1));
  localparam int SRC_W = 8;
  localparam int SRCS = 1 << SRC_W;
  localparam int LANE_CNT_W = $clog2(LANES + 1);
  localparam int SYNC_SPAN = 64;
  localparam int GROUP = 8;
  localparam int GROUPS = LANES / GROUP;
  localparam int START_SPACING = 3;

  // configuration ranges
  localparam int N_MIN = 256;
  localparam int N_STEP = 64;
  localparam int N_W = $clog2(N_MAX + 1);
  localparam int M_W = $clog2(M_MAX + 1);
  localparam int THR_W = 16;
  localparam int L_MIN = 4;
  localparam int L_MAX = 16;
  localparam int L_W = 5;
  localparam int S_MAX = 15;
  localparam int S_W = 4;
  localparam int SYNC_THR_W = 8;
  localparam int SYNC_WORD_W = 2 * SYNC_SPAN;

  // configuration reset values
  localparam int N_RESET = (N_MAX >= 512) ? 512 : N_MAX;
  localparam int M_RESET = (M_MAX >= 16) ? 16 : M_MAX;
  localparam int THR_RESET = 'h0f5c;
  localparam int L_RESET = 8;
  localparam int SYNC_THR_RESET = 'h80;

  // estimator schedule
  localparam int WIN_BEATS_MAX = N_MAX / LANES;
  localparam int WIN_BEAT_W = max2(1, $clog2(WIN_BEATS_MAX));
  localparam int PASSES_MAX = ceil_div(M_MAX, 2);
  localparam int PASS_W = max2(1, $clog2(PASSES_MAX + 1));
  localparam int MACS = 4 * LANES;
  localparam int HIST_BEATS = ceil_div(M_MAX, LANES);
  localparam int SOLVE_PASS_MIN = 6;
  localparam int PASS_CYCLES_MAX = max2(WIN_BEATS_MAX, SOLVE_PASS_MIN);
  localparam int FRONT_CYCLES = 4;
  localparam int BACK_CYCLES = 19;
  localparam int DELAY_MARGIN = 32;
  localparam int DELAY_BEATS = PASSES_MAX * PASS_CYCLES_MAX + DELAY_MARGIN;
  localparam int DELAY_W = $clog2(DELAY_BEATS);
  localparam int TS_W = DELAY_W + 2;
  localparam int SLOTS = 2;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int CONTEXTS = 2;

  // per-burst queues and sequence numbers
  localparam int BURSTS_IN_LINE = ceil_div(DELAY_BEATS, START_SPACING);
  localparam int QUEUE_DEPTH = 1 << $clog2(BURSTS_IN_LINE + 8);

  // output buffer
  localparam int SYNC_LAT = 6;
  localparam int STALL_MAX = 32;
  localparam int RD_PIPE = 2;
  localparam int SYNC_WAIT = (S_MAX + 1) * SYNC_SPAN / LANES;
  localparam int BUF_NEED = SYNC_WAIT + SYNC_LAT + STALL_MAX + RD_PIPE + 1;
  localparam int BUF_DEPTH = 1 << $clog2(BUF_NEED);
  localparam int BUF_W = $clog2(BUF_DEPTH);
  localparam int REC_SLOTS = BUF_DEPTH + 2;
  localparam int SEQ_W = max2(8, $clog2(QUEUE_DEPTH + BUF_DEPTH) + 1);

  // fourth power
  localparam int SQ_SHIFT = 8;
  localparam int SQ_W = 12;
  localparam int Z_SHIFT = 7;
  localparam int Z_W = 12;
  localparam int C0_W = 2 * Z_W + $clog2(2 * N_MAX);
  localparam int PROD_W = 2 * Z_W + 1;
  localparam int ACC_W = PROD_W + $clog2(2 * N_MAX);

  // lag solve
  localparam int ANG_W = 24;
  localparam int CORDIC_W = 20;
  localparam int CORDIC_ITERS = 16;
  localparam int CORDIC_X_W = CORDIC_W + 2;
  localparam int MAG_W = CORDIC_X_W;
  localparam int Q_SUM_W = MAG_W + $clog2(M_MAX + 1);
  localparam int PHI_W = ANG_W + $clog2(M_MAX + 1) + 4;
  localparam int CT_FRAC = 32;
  localparam int CT_W = CT_FRAC + 1;
  localparam int LS_SUM_W = PHI_W + $clog2(M_MAX * (M_MAX + 1) * (2 * M_MAX + 1) / 6 + 1);
  localparam int EST_W = 32;
  localparam int EST_SHIFT = CT_FRAC + 2 - (EST_W - ANG_W);
  localparam int KQ = 26981;
  localparam int KQ_FRAC = 14;
  localparam int QUAL_W = 16;

  // nco and derotation
  localparam int LUT_IDX_W = 10;
  localparam int LUT_W = 12;
  localparam int LUT_AMP = 2047;
  localparam int ROT_SHIFT = 11;

  // carrier phase
  localparam int CPE_ITERS = 12;
  localparam int PA_W = 12;
  localparam int TRACK_W = PA_W + 2;
  localparam int SLIP_LIMIT = 3 << (PA_W - 3);
  localparam int SLIP_W = 8;
  localparam int WSUM_W = Z_W + $clog2(2 * L_MAX + 1) + 1;

  // fallback reasons
  typedef enum logic [1:0] {
    FB_NONE    = 2'd0,
    FB_QUALITY = 2'd1,
    FB_SHORT   = 2'd2,
    FB_BUSY    = 2'd3
  } fb_reason_e;

  // beats
  typedef logic signed [SYM_W-1:0] sym_t;

  typedef struct packed {
    sym_t q;
    sym_t i;
  } cplx_t;

  typedef cplx_t [LANES-1:0] lanes_t;

  typedef struct packed {
    lanes_t y;
    lanes_t x;
  } beat_t;

  localparam int BEAT_W = $bits(beat_t);

  typedef logic signed [Z_W-1:0] z_t;

  typedef struct packed {
    z_t q;
    z_t i;
  } zc_t;

  typedef zc_t [LANES-1:0] zlanes_t;

  typedef struct packed {
    zlanes_t y;
    zlanes_t x;
  } zbeat_t;

  localparam int ZBEAT_W = $bits(zbeat_t);

  typedef struct packed {
    logic signed [ACC_W-1:0] q;
    logic signed [ACC_W-1:0] i;
  } lag_sum_t;

  // input sideband
  typedef struct packed {
    logic [LANE_CNT_W-1:0] lanes;
    logic [SRC_W-1:0]      src;
    logic                  start;
  } tuser_in_t;

  localparam int TUSER_IN_W = $bits(tuser_in_t);

  // beat sideband from bcr_ingress onwards
  typedef struct packed {
    logic                  trunc;
    logic [SEQ_W-1:0]      seq;
    logic [SRC_W-1:0]      src;
    logic [LANE_CNT_W-1:0] lanes;
    logic                  last;
    logic                  first;
  } side_t;

  // per-burst settings captured at the first beat
  typedef struct packed {
    logic [THR_W-1:0] thr;
    logic [M_W-1:0]   m;
    logic [N_W-1:0]   n;
  } est_cfg_t;

  // window tap to the estimator
  typedef struct packed {
    logic [TS_W-1:0]       t_first;
    est_cfg_t              cfg;
    logic [SEQ_W-1:0]      seq;
    logic [SLOT_W-1:0]     slot;
    logic [LANE_CNT_W-1:0] lanes;
    logic                  last;
    logic                  first;
  } tap_side_t;

  // descriptor to bcr_solve, one per accepted burst
  typedef struct packed {
    logic             admitted;
    est_cfg_t         cfg;
    logic [N_W-1:0]   n_eff;
    logic [SRC_W-1:0] src;
    logic [SEQ_W-1:0] seq;
  } desc_t;

  // job from bcr_xcorr to bcr_solve
  typedef enum logic [1:0] {
    JOB_DONE  = 2'd0,
    JOB_BUSY  = 2'd1,
    JOB_SHORT = 2'd2
  } job_end_e;

  typedef struct packed {
    logic [M_W-1:0]   m;
    logic [SEQ_W-1:0] seq;
  } job_t;

  typedef struct packed {
    logic [C0_W-1:0]   c0;
    lag_sum_t          lag_b;
    lag_sum_t          lag_a;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0]  seq;
  } lag_pair_t;

  typedef struct packed {
    job_end_e         status;
    logic [SEQ_W-1:0] seq;
  } job_end_t;

  // per-burst result, in the queue to bcr_nco and on the record
  typedef struct packed {
    logic              no_stored;
    fb_reason_e        reason;
    logic              fallback;
    logic [QUAL_W-1:0] quality;
    logic [EST_W-1:0]  step;
    logic [EST_W-1:0]  est;
  } result_t;

  typedef struct packed {
    result_t          res;
    logic [SEQ_W-1:0] seq;
  } res_entry_t;

  // record fields carried with the last beat after bcr_nco
  typedef struct packed {
    logic [SLIP_W-1:0] slips;
    result_t           res;
  } rec_t;

  typedef struct packed {
    rec_t  rec;
    side_t side;
  } pipe_side_t;

  // lanes in use, every lane but on a last beat with a count of 1 to LANES
  function automatic logic [LANE_CNT_W-1:0] lane_count(input logic last,
                                                       input logic [LANE_CNT_W-1:0] lanes);
    if (!last || lanes == '0 || lanes > LANE_CNT_W'(LANES)) begin
      return LANE_CNT_W'(LANES);
    end
    return lanes;
  endfunction

  // unused lanes of a beat set to zero
  function automatic beat_t mask_lanes(input beat_t data, input logic [LANE_CNT_W-1:0] count);
    beat_t masked;
    masked = data;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= int'(count)) begin
        masked.x[lane] = '0;
        masked.y[lane] = '0;
      end
    end
    return masked;
  endfunction

  // sync decision
  typedef struct packed {
    logic [1:0]       rot_y;
    logic             found_y;
    logic [1:0]       rot_x;
    logic             found_x;
    logic [SEQ_W-1:0] seq;
  } sync_dec_t;

  // output sideband
  typedef struct packed {
    logic              bad_overrun;
    logic              bad_trunc;
    logic              bad;
    logic [SLIP_W-1:0] slips;
    logic [1:0]        rot_y;
    logic              found_y;
    logic [1:0]        rot_x;
    logic              found_x;
    result_t           res;
  } record_t;

  typedef struct packed {
    record_t               rec;
    logic [LANE_CNT_W-1:0] lanes;
    logic                  first;
    logic [SEQ_W-1:0]      seq;
    logic [SRC_W-1:0]      src;
  } tuser_out_raw_t;

  localparam int TUSER_OUT_W = 8 * ceil_div($bits(tuser_out_raw_t), 8);

  // configuration from bcr_regs
  typedef struct packed {
    logic [SYNC_WORD_W-1:0] sync_word;
    logic [SYNC_THR_W-1:0]  sync_thr;
    logic [S_W-1:0]         sync_off;
    logic [L_W-1:0]         cpe_l;
    est_cfg_t               est;
  } cfg_t;

  // events to the counters
  typedef struct packed {
    logic              seq_err;
    logic              lost_burst;
    logic              overrun_burst;
    logic              dropped_beat;
    logic [SLIP_W-1:0] slips;
    logic              slips_valid;
    logic [1:0]        sync_absent;
    logic              no_stored;
    logic              fb_busy;
    logic              fb_short;
    logic              fb_quality;
    logic              estimated;
    logic              truncated;
    logic              framing_err;
    logic              burst_in;
  } events_t;

  // source table access from bcr_regs
  typedef struct packed {
    logic [31:0]      wdata;
    logic [SRC_W-1:0] idx;
    logic             we;
  } tbl_req_t;

  // 1/sum(j^2) for j = 1..k, unsigned with CT_FRAC fraction bits
  function automatic logic [CT_W-1:0] ls_coef(input int k);
    longint unsigned sum_sq;
    longint unsigned num;
    sum_sq = longint'(k) * (longint'(k) + 1) * (2 * longint'(k) + 1) / 6;
    if (sum_sq == 0) begin
      return '0;
    end
    num = (64'd1 << CT_FRAC) + sum_sq / 2;
    return CT_W'(num / sum_sq);
  endfunction

  // cordic angle table, atan(2^-i) in 2^-ANG_W turn
  localparam int ATAN_ENTRIES = 24;
  localparam logic [ANG_W-1:0] ATAN_TABLE[ATAN_ENTRIES] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20,
      24'd10,
      24'd5,
      24'd3,
      24'd1,
      24'd1,
      24'd0
  };

  typedef logic [ATAN_ENTRIES*ANG_W-1:0] atan_bits_t;

  // first count angles rounded to 2^-width turn, angle i at bit i * width
  function automatic atan_bits_t atan_pack(input int width, input int count);
    atan_bits_t             bits;
    logic       [ANG_W-1:0] angle;
    bits = '0;
    for (int i = 0; i < count; i++) begin
      angle = (ATAN_TABLE[i] + ((ANG_W'(1) << (ANG_W - width)) >> 1)) >> (ANG_W - width);
      bits  = bits | (atan_bits_t'(angle) << (i * width));
    end
    return bits;
  endfunction

  typedef logic [CPE_ITERS-1:0][PA_W-1:0] cpe_atan_t;

endpackage
