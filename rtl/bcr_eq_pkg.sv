package bcr_eq_pkg;

  import bcr_pkg::*;

  // build parameters
`ifdef BCR_EQ_NTAPS
  localparam int NTAPS = `BCR_EQ_NTAPS;
`else
  localparam int NTAPS = 7;
`endif
`ifdef BCR_EQ_T_MAX
  localparam int T_MAX = `BCR_EQ_T_MAX;
`else
  localparam int T_MAX = 512;
`endif
`ifdef BCR_EQ_M_MAX
  localparam int EQ_M_MAX = `BCR_EQ_M_MAX;
`else
  localparam int EQ_M_MAX = 16;
`endif

  // taps and matrix
  localparam int HALF = (NTAPS - 1) / 2;
  localparam int TRIBS = 4;
  localparam int DIM = TRIBS * NTAPS;
  localparam int DIM_W = $clog2(DIM + 1);
  localparam int NTAPS_ALL = TRIBS * TRIBS * NTAPS;
  localparam int W_TAP = 12;
  localparam int TAP_FRAC = 9;
  localparam int SET_W = NTAPS_ALL * W_TAP;
  localparam int TAP_WORDS = ceil_div(SET_W, 32);

  // training
  localparam int T_MIN = 64;
  localparam int T_STEP = 64;
  localparam int T_W = $clog2(T_MAX + 1);
  localparam int EQ_M_W = $clog2(EQ_M_MAX + 1);
  localparam int TB_MAX = T_MAX / LANES;
  localparam int TB_W = max2(1, $clog2(TB_MAX + 1));
  localparam int BEAT_IDX_W = max2(1, $clog2(TB_MAX));
  localparam int REF_W = 4;
  localparam int TRAIN_WORDS = T_MAX / 8;
  localparam int BANK_W = T_MAX * REF_W;
  localparam int AMP_W = 8;
  localparam int LAMBDA_W = 20;
  localparam int EQ_THR_W = 16;
  localparam int EQ_SLOTS = 2;
  localparam int EQ_SLOT_W = 1;

  // configuration reset values
  localparam int T_RESET = (T_MAX >= 512) ? 512 : T_MAX;
  localparam int EQ_M_RESET = (EQ_M_MAX >= 16) ? 16 : EQ_M_MAX;
  localparam int AMP_RESET = 128;
  localparam int LAMBDA_RESET = 4096;
  localparam int EQ_THR_RESET = 'h8000;

  // correlation engine, 16 correlations a cycle over the lanes of one beat
  localparam int CORR_PAR = 16;
  localparam int EQ_MACS = CORR_PAR * LANES;
  localparam int R_CORRS = 10 + 16 * (NTAPS - 1);
  localparam int R_SWEEPS = ceil_div(R_CORRS, CORR_PAR);
  localparam int P_CORRS = DIM * TRIBS;
  localparam int P_SWEEPS = ceil_div(P_CORRS, CORR_PAR);
  localparam int PASSES_EQ_MAX = ceil_div(EQ_M_MAX, 2);
  localparam int SWEEP_W = $clog2(max2(max2(R_SWEEPS, PASSES_EQ_MAX), P_SWEEPS) + 1);

  // sums, none wraps at T_MAX with every input at full scale
  localparam int R_W = 2 * SYM_W + $clog2(T_MAX) + 1;
  localparam int P_W = 2 * SYM_W + $clog2(T_MAX) + 1;
  localparam int ET_W = 2 * SYM_W + $clog2(4 * T_MAX);
  localparam int FOE_ACC_W = 2 * SYM_W + 4 + $clog2(T_MAX);
  localparam int FOE_C0_W = 2 * SYM_W + 2 + $clog2(T_MAX);

  // elimination
  localparam int GJ_W = 18;
  localparam int GJ_PROD_W = 2 * GJ_W + 1;
  localparam int RECIP_W = GJ_W;
  localparam int GJ_SHIFT_W = 6;
  localparam int TAP_S_W = GJ_W + P_W + $clog2(DIM);
  localparam int F_W = W_TAP + P_W + $clog2(DIM * TRIBS) + 1;
  localparam int QUAL_EQ_W = 16;

  // job schedule, upper bounds the units meet, cycles from the job's start
  localparam int R_LAT = 6;
  localparam int FOE_LAT = 20;
  localparam int FOE_PASS_MIN = 6;
  localparam int GJ_INIT = 2;
  localparam int PIVOT_CYCLES = 3;
  localparam int GJ_BACK = 12;
  localparam int GJ_LAT = GJ_INIT + DIM * PIVOT_CYCLES + GJ_BACK;
  localparam int P_LAT = 6;
  localparam int W_LAT = 36;
  localparam int RD_LAT = 2;
  localparam int ELIGIBLE_LAT = 4;
  localparam int DEC_LEAD = 4;
  localparam int SET_LEAD = 2;
  localparam int EQ_DELAY_MARGIN = 16;

  // step w known, the lag solver takes a pass at most every FOE_PASS_MIN cycles
  function automatic int foe_cycles(input int t, input int m);
    int tb;
    tb = t / LANES;
    return tb + max2(tb, FOE_PASS_MIN) * (ceil_div(m, 2) - 1) + FOE_LAT;
  endfunction

  // job length for training T and M lags, the engine is busy for exactly this long
  function automatic int acq_cycles(input int t, input int m);
    int tb;
    int gj_path;
    int p_start;
    int p_path;
    tb = t / LANES;
    gj_path = tb * R_SWEEPS + R_LAT + GJ_LAT;
    p_start = max2(tb * R_SWEEPS, foe_cycles(t, m));
    p_path = p_start + tb * P_SWEEPS + P_LAT;
    return max2(gj_path, p_path) + W_LAT;
  endfunction

  localparam int ACQ_MAX = acq_cycles(T_MAX, EQ_M_MAX);
  localparam int ACQ_W = $clog2(ACQ_MAX + 1);
  localparam int EQ_DELAY_BEATS = TB_MAX + ELIGIBLE_LAT + ACQ_MAX + DEC_LEAD + EQ_DELAY_MARGIN;
  localparam int EQ_DELAY_LIMIT = EQ_DELAY_BEATS - DEC_LEAD;
  localparam int EQ_TS_W = $clog2(EQ_DELAY_BEATS) + 2;
  localparam int EQ_DELAY_PROD_MAX = 256;

  // output side
  localparam int FIR_PIPE = 4;
  localparam int EQ_LATENCY = EQ_DELAY_BEATS + FIR_PIPE;

  // per-burst queues and sequence numbers
  localparam int EQ_BURSTS_IN_LINE = ceil_div(EQ_DELAY_BEATS, START_SPACING);
  localparam int EQ_QUEUE_DEPTH = 1 << $clog2(EQ_BURSTS_IN_LINE + 8);
  localparam int EQ_SEQ_W = max2(8, $clog2(EQ_QUEUE_DEPTH) + 1);
  localparam int SET_BUF = 2;

  // kinds of applied set
  typedef enum logic [1:0] {
    SET_NEW      = 2'd0,
    SET_STORED   = 2'd1,
    SET_IDENTITY = 2'd2
  } set_kind_e;

  // tap set, tap (out, in, n) at flat index (out * 4 + in) * NTAPS + n
  typedef logic signed [W_TAP-1:0] tap_t;
  typedef tap_t [NTAPS_ALL-1:0] tap_set_t;

  function automatic int tap_index(input int out, input int in, input int n);
    return (out * TRIBS + in) * NTAPS + n;
  endfunction

  function automatic tap_set_t identity_set();
    tap_set_t set;
    set = '0;
    for (int trib = 0; trib < TRIBS; trib++) begin
      set[tap_index(trib, trib, HALF)] = tap_t'(1 << TAP_FRAC);
    end
    return set;
  endfunction

  // training reference, 4 bits a symbol: XI, XQ, YI, YQ, set for -1
  typedef logic [REF_W-1:0] ref_sym_t;
  typedef ref_sym_t [LANES-1:0] ref_beat_t;
  typedef logic [BANK_W-1:0] bank_t;

  // per-burst settings captured at the first beat
  typedef struct packed {
    logic                 bank;
    logic [EQ_THR_W-1:0]  thr;
    logic [LAMBDA_W-1:0]  lambda;
    logic [AMP_W-1:0]     amp;
    logic [EQ_M_W-1:0]    m;
    logic [T_W-1:0]       t;
  } eq_cfg_t;

  // beat sideband through the delay line
  typedef struct packed {
    logic                  trunc;
    logic [EQ_SEQ_W-1:0]   seq;
    logic [SRC_W-1:0]      src;
    logic [LANE_CNT_W-1:0] lanes;
    logic                  last;
    logic                  first;
  } eq_side_t;

  // one per accepted burst, at its first beat
  typedef struct packed {
    logic [EQ_TS_W-1:0]  t_first;
    eq_cfg_t             cfg;
    logic [EQ_SLOT_W-1:0] slot;
    logic                admitted;
    logic [SRC_W-1:0]    src;
    logic [EQ_SEQ_W-1:0] seq;
  } eq_desc_t;

  // training of an admitted burst complete, or the burst ended inside it
  typedef struct packed {
    logic                 short_len;
    logic                 short_train;
    logic [EQ_SLOT_W-1:0] slot;
    logic [EQ_SEQ_W-1:0]  seq;
  } eq_train_t;

  // job from the scheduler
  typedef struct packed {
    eq_cfg_t              cfg;
    logic [EQ_SLOT_W-1:0] slot;
    logic [EQ_SEQ_W-1:0]  seq;
  } eq_job_t;

  // store reads, the tag comes back with the data
  typedef enum logic [1:0] {
    SWEEP_RF = 2'd0,
    SWEEP_P  = 2'd1
  } sweep_kind_e;

  typedef struct packed {
    sweep_kind_e           kind;
    logic [SWEEP_W-1:0]    sweep;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic                  first;
  } rd_tag_t;

  // correlations
  typedef logic signed [R_W-1:0] r_val_t;
  typedef r_val_t [R_CORRS-1:0] r_set_t;
  typedef logic signed [P_W-1:0] p_val_t;
  typedef p_val_t [P_CORRS-1:0] p_set_t;

  // index of c_ab(0) for a <= b, then c_ab(l) for l >= 1 in order of l, a, b
  function automatic int r_index(input int a, input int b, input int l);
    int lo;
    int hi;
    if (l == 0) begin
      lo = (a < b) ? a : b;
      hi = (a < b) ? b : a;
      return lo * TRIBS - lo * (lo - 1) / 2 + (hi - lo);
    end
    return 10 + (l - 1) * 16 + a * TRIBS + b;
  endfunction

  // P entry of row (in, n) and column out
  function automatic int p_index(input int in, input int n, input int out);
    return (in * NTAPS + n) * TRIBS + out;
  endfunction

  // elimination result: X(i, j) mantissas, reciprocals of the final pivots
  typedef logic signed [GJ_W-1:0] gj_m_t;
  typedef gj_m_t [DIM-1:0][DIM-1:0] gj_x_t;
  localparam int NB_W = $clog2(GJ_W);

  typedef struct packed {
    logic [DIM-1:0]                  pivot_ok;
    logic [GJ_SHIFT_W-1:0]           sh0;
    logic [DIM-1:0][NB_W-1:0]        nb;
    logic [DIM-1:0][RECIP_W-1:0]     q;
    gj_x_t                           x;
  } gj_out_t;

  // burst record, on the sideband with the first output beat
  typedef struct packed {
    logic [EST_W-1:0]     step;
    logic [QUAL_EQ_W-1:0] quality;
    set_kind_e            kind;
    fb_reason_e           reason;
    logic [SRC_W-1:0]     src;
    logic [EQ_SEQ_W-1:0]  seq;
  } eq_record_t;

  localparam int EQ_REC_W = 8 * ceil_div($bits(eq_record_t), 8);

  // result of a job
  typedef struct packed {
    tap_set_t             taps;
    logic                 reliable;
    logic [QUAL_EQ_W-1:0] quality;
    logic [EST_W-1:0]     step;
    logic [EQ_SEQ_W-1:0]  seq;
  } eq_result_t;

  // events to the counters
  typedef struct packed {
    logic seq_err;
    logic fb_identity;
    logic fb_busy;
    logic fb_short;
    logic fb_quality;
    logic solved;
    logic truncated;
    logic framing_err;
    logic burst_in;
  } eq_events_t;

  // tap table access from bcr_eq_regs
  typedef enum logic [1:0] {
    TBL_NONE  = 2'd0,
    TBL_READ  = 2'd1,
    TBL_WRITE = 2'd2,
    TBL_INVAL = 2'd3
  } tbl_op_e;

  typedef struct packed {
    tap_set_t         set;
    logic [SRC_W-1:0] idx;
    tbl_op_e          op;
  } eq_tbl_req_t;

  typedef struct packed {
    tap_set_t set;
    logic     valid;
  } eq_tbl_rsp_t;

endpackage
