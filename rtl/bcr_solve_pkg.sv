package bcr_solve_pkg;

  import bcr_pkg::*;

  // normalization
  localparam int C0N_W = CORDIC_W - 2;
  localparam int SHIFT_MAX = (C0_W > C0N_W) ? C0_W - C0N_W : 0;
  localparam int SHIFT_W = max2(1, $clog2(SHIFT_MAX + 1));

  // quality denominator D = (M * C0n * KQ) >> KQ_FRAC
  localparam int KQ_W = $clog2(KQ + 1);
  localparam int DK_W = C0N_W + KQ_W;
  localparam int D_W = DK_W + M_W - KQ_FRAC;

  // quality divider, four radix-16 digits
  localparam int DIGITS = QUAL_W / 4;
  localparam int DIV_X_W = D_W + 4;

  // least-squares weights per pass
  localparam int LAG_MAX = 2 * PASSES_MAX;
  localparam int U_MAX = max2(5, LAG_MAX);
  localparam int U_W = $clog2(U_MAX + 1);
  localparam int WSQ_MAX = (LAG_MAX - 1) * (LAG_MAX - 1) + LAG_MAX * LAG_MAX;
  localparam int WSQ_W = $clog2(WSQ_MAX + 1);
  localparam int CO_W = CT_W + 2;
  localparam int COEF_IDX_W = $clog2(LAG_MAX + 1);
  localparam int NUM_W = LS_SUM_W + CT_W;
  localparam int V_W = ANG_W + U_W + 2;

  // rounding of the slope (2^-32) and of the estimate (2^-EST_SHIFT)
  localparam int SLOPE_SHIFT = CT_FRAC;

  // source table and queues
  localparam int TBL_W = 32;
  // every burst in the delay line can wait here behind one long job
  localparam int END_DEPTH = QUEUE_DEPTH;
  localparam int JOBS_MAX = 8;

  typedef struct packed {
    logic              b_used;
    logic              last;
    logic              first;
    logic [PASS_W-1:0] pass;
    logic [M_W-1:0]    m;
    logic [SEQ_W-1:0]  seq;
  } pass_meta_t;

  // weights of the pass in S(2p): lag a, lag b, the slope, and the index of c
  typedef struct packed {
    logic [COEF_IDX_W-1:0] coef_idx;
    logic [WSQ_W-1:0]      w_sq;
    logic [U_W-1:0]        u_b;
    logic [U_W-1:0]        u_a;
  } pass_weights_t;

  // estimate of one job, from its last pass
  typedef struct packed {
    logic              exact;
    logic              d_zero;
    logic [QUAL_W-1:0] quality;
    logic [EST_W-1:0]  est;
    logic [SEQ_W-1:0]  seq;
  } done_t;

  typedef logic [CORDIC_ITERS-1:0][ANG_W-1:0] atan_t;

  function automatic atan_t atan_table();
    return atan_t'(atan_pack(ANG_W, CORDIC_ITERS));
  endfunction

  // c(k) for every index the pass can form, zero past LAG_MAX
  typedef logic [CT_W-1:0] coef_table_t[1<<COEF_IDX_W];

  function automatic coef_table_t coef_table();
    coef_table_t table_out;
    for (int k = 0; k < (1 << COEF_IDX_W); k++) begin
      table_out[k] = (k <= LAG_MAX) ? ls_coef(k) : '0;
    end
    return table_out;
  endfunction

endpackage
