module bcr_eq_foe
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
  import bcr_xcorr_pkg::*;
  import bcr_solve_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job start
    input logic    i_job_valid,
    input eq_job_t i_job,

    // store read stream
    input logic      i_rd_valid,
    input beat_t     i_rd_data,
    input ref_beat_t i_rd_ref,
    input rd_tag_t   i_rd_tag,

    // coarse offset of the job
    output logic             o_w_valid,
    output logic [EST_W-1:0] o_w
);

  localparam int PASSES = PASSES_EQ_MAX;
  localparam int PASS_IDX_W = max2(1, $clog2(PASSES));
  localparam int TERM_W = 2 * SYM_W + 3;
  localparam int C0_TERM_W = 2 * SYM_W + 3;
  localparam int LEVELS = csa_levels(LANES);
  localparam int PAIR_W = 4 * FOE_ACC_W;
  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int STEP_SHIFT = CT_FRAC - (EST_W - ANG_W);

  typedef logic signed [FOE_ACC_W-1:0] acc_t;
  typedef logic signed [TERM_W-1:0] term_t;

  typedef struct packed {
    acc_t b_q;
    acc_t b_i;
    acc_t a_q;
    acc_t a_i;
  } pair_t;

  // job state
  logic               busy_r;
  logic [ EQ_M_W-1:0] m_r;
  logic [SWEEP_W-1:0] passes_r;
  logic [   TB_W-1:0] beats_r;
  logic               done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_job_valid) begin
      busy_r <= 1'b1;
    end else if (done) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      m_r      <= i_job.cfg.m;
      passes_r <= SWEEP_W'((i_job.cfg.m + 1'b1) >> 1);
      beats_r  <= TB_W'(i_job.cfg.t >> LANE_SHIFT);
    end
  end

  // stage 0: beats of the sweeps that carry lags of this job
  logic take;
  logic valid_s0;
  logic first_s0;
  logic last_s0;
  logic [PASS_IDX_W-1:0] pass_s0;
  logic b_used_s0;
  beat_t cur_r;
  beat_t prev_r;
  ref_beat_t cur_ref_r;
  ref_beat_t prev_ref_r;

  assign take = i_rd_valid && (i_rd_tag.kind == SWEEP_RF) && busy_r && (i_rd_tag.sweep < passes_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      first_s0   <= i_rd_tag.first;
      last_s0    <= i_rd_tag.last;
      pass_s0    <= PASS_IDX_W'(i_rd_tag.sweep);
      b_used_s0  <= (EQ_M_W + 1)'({i_rd_tag.sweep, 1'b0}) + (EQ_M_W + 1)'(2) <= (EQ_M_W + 1)'(m_r);
      cur_r      <= i_rd_data;
      prev_r     <= cur_r;
      cur_ref_r  <= i_rd_ref;
      prev_ref_r <= cur_ref_r;
    end
  end

  // lag terms, lags 2p+1 and 2p+2 of sweep p
  term_t term_re[2][LANES];
  term_t term_im[2][LANES];

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      cplx_t    opt_x  [PASSES];
      cplx_t    opt_y  [PASSES];
      ref_sym_t opt_ref[PASSES];
      logic     opt_low[PASSES];

      // symbol k-m sits in this beat or, for the low lanes, in the one before
      for (genvar pass = 0; pass < PASSES; pass++) begin : g_option
        localparam int LAG = 2 * pass + 1 + slot;
        if (LAG > LANES) begin : g_none
          assign opt_x[pass]   = '0;
          assign opt_y[pass]   = '0;
          assign opt_ref[pass] = '0;
          assign opt_low[pass] = 1'b1;
        end else if (lane >= LAG) begin : g_this
          assign opt_x[pass]   = cur_r.x[lane-LAG];
          assign opt_y[pass]   = cur_r.y[lane-LAG];
          assign opt_ref[pass] = cur_ref_r[lane-LAG];
          assign opt_low[pass] = 1'b0;
        end else begin : g_prev
          assign opt_x[pass]   = prev_r.x[lane+LANES-LAG];
          assign opt_y[pass]   = prev_r.y[lane+LANES-LAG];
          assign opt_ref[pass] = prev_ref_r[lane+LANES-LAG];
          assign opt_low[pass] = 1'b1;
        end
      end

      logic keep;

      assign keep = (slot == 0 || b_used_s0) && !(first_s0 && opt_low[pass_s0]);

      bcr_eq_foe_term #(
          .TERM_W(TERM_W)
      ) u_term (
          .i_clk    (i_clk),
          .i_keep   (keep),
          .i_x      (cur_r.x[lane]),
          .i_y      (cur_r.y[lane]),
          .i_ref    (cur_ref_r[lane]),
          .i_x_lag  (opt_x[pass_s0]),
          .i_y_lag  (opt_y[pass_s0]),
          .i_ref_lag(opt_ref[pass_s0]),
          .o_re     (term_re[slot][lane]),
          .o_im     (term_im[slot][lane])
      );
    end
  end

  // C(0) terms, 2 |r_k|^2 over both polarizations
  typedef logic [C0_TERM_W-1:0] c0_term_t;

  beat_t c0_beat_s1;
  c0_term_t c0_term_s2[LANES];

  always_ff @(posedge i_clk) begin
    c0_beat_s1 <= cur_r;
  end

  function automatic c0_term_t square(input sym_t value);
    return c0_term_t'(value * value);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      c0_term_s2[lane] <= (square(c0_beat_s1.x[lane].i) + square(c0_beat_s1.x[lane].q) +
                           square(c0_beat_s1.y[lane].i) + square(c0_beat_s1.y[lane].q)) << 1;
    end
  end

  // control along stages 1 to 3
  logic [3:1] valid_r;
  logic first_r[1:3];
  logic last_r[1:3];
  logic [PASS_IDX_W-1:0] pass_r[1:3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:1], valid_s0};
    end
  end

  always_ff @(posedge i_clk) begin
    first_r[1] <= first_s0;
    last_r[1]  <= last_s0;
    pass_r[1]  <= pass_s0;
    for (int stage = 2; stage <= 3; stage++) begin
      first_r[stage] <= first_r[stage-1];
      last_r[stage]  <= last_r[stage-1];
      pass_r[stage]  <= pass_r[stage-1];
    end
  end

  // stage 3: carry-save sums over the lanes
  logic [3:0][1:0][FOE_ACC_W-1:0] part_s3;
  logic [1:0][FOE_C0_W-1:0] c0_part_s3;

  for (genvar value = 0; value < 4; value++) begin : g_tree
    logic [LANES-1:0][FOE_ACC_W-1:0] rows;
    logic [1:0][FOE_ACC_W-1:0] reduced;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_row
      if (value == 0) begin : g_a_i
        assign rows[lane] = FOE_ACC_W'(term_re[0][lane]);
      end else if (value == 1) begin : g_a_q
        assign rows[lane] = FOE_ACC_W'(term_im[0][lane]);
      end else if (value == 2) begin : g_b_i
        assign rows[lane] = FOE_ACC_W'(term_re[1][lane]);
      end else begin : g_b_q
        assign rows[lane] = FOE_ACC_W'(term_im[1][lane]);
      end
    end

    bcr_xcorr_csa #(
        .W       (FOE_ACC_W),
        .ROWS_IN (LANES),
        .LEVELS  (LEVELS),
        .ROWS_OUT(2)
    ) u_csa (
        .i_rows(rows),
        .o_rows(reduced)
    );

    always_ff @(posedge i_clk) begin
      part_s3[value] <= reduced;
    end
  end

  logic [LANES-1:0][FOE_C0_W-1:0] c0_rows;
  logic [1:0][FOE_C0_W-1:0] c0_reduced;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_c0_row
    assign c0_rows[lane] = FOE_C0_W'(c0_term_s2[lane]);
  end

  bcr_xcorr_csa #(
      .W       (FOE_C0_W),
      .ROWS_IN (LANES),
      .LEVELS  (LEVELS),
      .ROWS_OUT(2)
  ) u_c0_csa (
      .i_rows(c0_rows),
      .o_rows(c0_reduced)
  );

  always_ff @(posedge i_clk) begin
    c0_part_s3 <= c0_reduced;
  end

  // stage 4: one carry-propagate add a beat
  pair_t pair_next;
  logic [FOE_C0_W-1:0] c0_next;
  logic [FOE_C0_W-1:0] c0_acc;
  logic c0_add;

  logic [3:0][FOE_ACC_W-1:0] acc_next;
  logic [3:0][FOE_ACC_W-1:0] acc;

  for (genvar value = 0; value < 4; value++) begin : g_acc
    bcr_xcorr_acc #(
        .W(FOE_ACC_W)
    ) u_acc (
        .i_clk     (i_clk),
        .i_add     (valid_r[3]),
        .i_clear   (valid_r[3] && first_r[3]),
        .i_sum     (part_s3[value][0]),
        .i_carry   (part_s3[value][1]),
        .o_acc_next(acc_next[value]),
        .o_acc     (acc[value])
    );
  end

  assign pair_next.a_i = acc_next[0];
  assign pair_next.a_q = acc_next[1];
  assign pair_next.b_i = acc_next[2];
  assign pair_next.b_q = acc_next[3];

  assign c0_add = valid_r[3] && (pass_r[3] == '0);

  bcr_xcorr_acc #(
      .W(FOE_C0_W)
  ) u_c0_acc (
      .i_clk     (i_clk),
      .i_add     (c0_add),
      .i_clear   (c0_add && first_r[3]),
      .i_sum     (c0_part_s3[0]),
      .i_carry   (c0_part_s3[1]),
      .o_acc_next(c0_next),
      .o_acc     (c0_acc)
  );

  // lag pairs wait here for the solver, which takes one every SOLVE_PASS_MIN cycles
  logic pair_we;
  logic [PASS_IDX_W:0] written_r;
  logic [PASS_IDX_W:0] issued_r;
  logic [$clog2(SOLVE_PASS_MIN+1)-1:0] gap_r;
  logic [FOE_C0_W-1:0] c0_r;
  logic issue;
  pair_t pair_rd;

  assign pair_we = valid_r[3] && last_r[3];
  assign issue   = busy_r && (issued_r < written_r) && (int'(gap_r) >= SOLVE_PASS_MIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      issued_r  <= '0;
      gap_r     <= '1;
    end else begin
      if (i_job_valid) begin
        written_r <= '0;
      end else if (pair_we) begin
        written_r <= written_r + 1'b1;
      end
      if (i_job_valid) begin
        issued_r <= '0;
      end else if (issue) begin
        issued_r <= issued_r + 1'b1;
      end
      if (issue) begin
        gap_r <= 1;
      end else if (int'(gap_r) < SOLVE_PASS_MIN) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_we && (pass_r[3] == '0)) begin
      c0_r <= c0_next;
    end
  end

  bcr_ram_1r1w #(
      .WIDTH(PAIR_W),
      .DEPTH(PASSES)
  ) u_pairs (
      .i_clk  (i_clk),
      .i_we   (pair_we),
      .i_waddr(pass_r[3]),
      .i_wdata(pair_next),
      .i_re   (issue),
      .i_raddr(PASS_IDX_W'(issued_r)),
      .o_rdata(pair_rd)
  );

  // pass of the solver
  logic pass_valid_r;
  pass_meta_t meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
    end else begin
      pass_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      meta_r.seq    <= '0;
      meta_r.m      <= M_W'(m_r);
      meta_r.pass   <= PASS_W'(issued_r + 1'b1);
      meta_r.first  <= issued_r == '0;
      meta_r.last   <= SWEEP_W'(issued_r + 1'b1) == passes_r;
      meta_r.b_used <= (EQ_M_W + 1)'({issued_r, 1'b0}) + (EQ_M_W + 1)'(2) <= (EQ_M_W + 1)'(m_r);
    end
  end

  lag_sum_t lag_a;
  lag_sum_t lag_b;

  assign lag_a.i = ACC_W'(pair_rd.a_i);
  assign lag_a.q = ACC_W'(pair_rd.a_q);
  assign lag_b.i = ACC_W'(pair_rd.b_i);
  assign lag_b.q = ACC_W'(pair_rd.b_q);

  logic  done_valid;
  done_t done_out;

  bcr_solve_pass #(
      .STEP_SHIFT(STEP_SHIFT)
  ) u_solve (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (pass_valid_r),
      .i_meta      (meta_r),
      .i_lag_a     (lag_a),
      .i_lag_b     (lag_b),
      .i_c0        (C0_W'(c0_r)),
      .o_done_valid(done_valid),
      .o_done      (done_out)
  );

  assign done = done_valid && busy_r;

  // step out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_w_valid <= 1'b0;
    end else begin
      o_w_valid <= done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done) begin
      o_w <= done_out.est;
    end
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, i_job.seq, i_job.slot, done_out.seq, done_out.quality, done_out.exact, done_out.d_zero,
                       c0_acc};

  // checks
  logic                  track_r;
  logic [   SWEEP_W-1:0] exp_sweep_r;
  logic [BEAT_IDX_W-1:0] exp_beat_r;
  logic                  w_sent_r;
  logic                  rf_read;
  logic                  exp_last;

  assign rf_read  = i_rd_valid && (i_rd_tag.kind == SWEEP_RF);
  assign exp_last = (TB_W + 1)'(exp_beat_r) + 1'b1 == (TB_W + 1)'(beats_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r  <= 1'b0;
      w_sent_r <= 1'b0;
    end else if (i_job_valid) begin
      track_r  <= 1'b1;
      w_sent_r <= 1'b0;
    end else if (done) begin
      w_sent_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      exp_sweep_r <= '0;
      exp_beat_r  <= '0;
    end else if (rf_read) begin
      if (exp_last) begin
        exp_sweep_r <= exp_sweep_r + 1'b1;
        exp_beat_r  <= '0;
      end else begin
        exp_beat_r <= exp_beat_r + 1'b1;
      end
    end
  end

  // the sum of a beat fits the accumulator, so its carry-save pair gives it exactly
  function automatic logic fits(input logic [FOE_ACC_W-1:0] base, input logic [FOE_ACC_W-1:0] sum,
                                input logic [FOE_ACC_W-1:0] carry);
    logic signed [FOE_ACC_W:0] wide;
    wide = (FOE_ACC_W + 1)'(signed'(base)) + (FOE_ACC_W + 1)'(signed'(FOE_ACC_W'(sum + carry)));
    return wide[FOE_ACC_W] == wide[FOE_ACC_W-1];
  endfunction

  function automatic logic c0_fits(input logic [FOE_C0_W-1:0] base, input logic [FOE_C0_W-1:0] sum,
                                   input logic [FOE_C0_W-1:0] carry);
    logic [FOE_C0_W:0] wide;
    wide = (FOE_C0_W + 1)'(base) + (FOE_C0_W + 1)'(FOE_C0_W'(sum + carry));
    return !wide[FOE_C0_W];
  endfunction

  logic headroom;

  always_comb begin
    headroom = 1'b1;
    for (int value = 0; value < 4; value++) begin
      if (!fits(first_r[3] ? '0 : acc[value], part_s3[value][0], part_s3[value][1])) begin
        headroom = 1'b0;
      end
    end
    if (c0_add && !c0_fits(first_r[3] ? '0 : c0_acc, c0_part_s3[0], c0_part_s3[1])) begin
      headroom = 1'b0;
    end
  end

  initial begin
    assert (EQ_M_MAX <= LANES)
    else $error("bcr_eq_foe: a lag reaches past the beat before");
    assert (PASSES_EQ_MAX <= PASSES_MAX)
    else $error("bcr_eq_foe: the solver counts fewer passes than the lags need");
    assert (FOE_C0_W <= C0_W && FOE_ACC_W <= ACC_W)
    else $error("bcr_eq_foe: the solver inputs are narrower than the sums");
  end

  property p_tag_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    rf_read && track_r && !i_job_valid |->
        i_rd_tag.sweep == exp_sweep_r && i_rd_tag.beat == exp_beat_r
        && i_rd_tag.first == (exp_beat_r == '0) && i_rd_tag.last == exp_last;
  endproperty

  property p_one_w;
    @(posedge i_clk) disable iff (!i_rst_n) done |-> !w_sent_r;
  endproperty

  property p_headroom;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> headroom;
  endproperty

  property p_no_restart;
    @(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !busy_r;
  endproperty

  property p_job_lags;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> i_job.cfg.m != '0 && int'(i_job.cfg.m) <= EQ_M_MAX;
  endproperty

  a_tag_order :
  assert property (p_tag_order);
  a_one_w :
  assert property (p_one_w);
  a_headroom :
  assert property (p_headroom);
  a_no_restart :
  assert property (p_no_restart);
  a_job_lags :
  assert property (p_job_lags);

endmodule
