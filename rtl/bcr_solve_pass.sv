module bcr_solve_pass
  import bcr_pkg::*;
  import bcr_solve_pkg::*;
#(
    parameter int STEP_SHIFT = EST_SHIFT
) (
    input logic i_clk,
    input logic i_rst_n,

    // lag pair of one pass
    input logic                  i_valid,
    input pass_meta_t            i_meta,
    input lag_sum_t              i_lag_a,
    input lag_sum_t              i_lag_b,
    input logic       [C0_W-1:0] i_c0,

    // estimate of a job, from its last pass
    output logic  o_done_valid,
    output done_t o_done
);

  localparam int STAGES = 12;
  localparam atan_t ATAN = atan_table();
  localparam coef_table_t COEF = coef_table();
  localparam logic signed [NUM_W-1:0] EST_ROUND = NUM_W'(1) <<< (STEP_SHIFT - 1);
  localparam logic signed [NUM_W-1:0] SLOPE_ROUND = NUM_W'(1) <<< (SLOPE_SHIFT - 1);
  localparam logic signed [NUM_W-1:0] EST_HIGH = (NUM_W'(1) <<< (EST_W - 1)) - NUM_W'(1);
  localparam logic signed [NUM_W-1:0] EST_LOW = -(NUM_W'(1) <<< (EST_W - 1));

  // With the shift of Bursa-CR the estimate stays below 2^30 + 2^27 for any lag angles at every
  // M up to 64, so the saturation below is reached only with a smaller shift.
  localparam logic signed [NUM_W-1:0] EST_REACH = (NUM_W'(1) <<< (EST_W - 2))
      + (NUM_W'(1) <<< (EST_W - 5));

  typedef logic signed [ANG_W-1:0] angle_t;
  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [LS_SUM_W-1:0] s_t;
  typedef logic [DIV_X_W:0] diff_t;
  typedef diff_t [15:0] diffs_t;

  // S(2p) = K + u_a delta_a + u_b delta_b with K = S(2p-2) + w_sq slope. Pass 1 has K = 0 and
  // u_a = 5, because Phi(2) = 2 Phi(1) + delta_b adds 4 Phi(1) to the Phi(1) of lag 1.
  function automatic pass_weights_t weights(input logic [M_W-1:0] m, input logic [PASS_W-1:0] pass,
                                            input logic first, input logic last,
                                            input logic b_used);
    pass_weights_t result;
    logic [WSQ_W-1:0] lag_a;
    logic [WSQ_W-1:0] lag_b;
    lag_a = WSQ_W'({pass, 1'b0} - 1'b1);
    lag_b = b_used ? WSQ_W'({pass, 1'b0}) : '0;
    if (first) begin
      result.u_a  = (m >= M_W'(2)) ? U_W'(5) : U_W'(1);
      result.u_b  = b_used ? U_W'(2) : '0;
      result.w_sq = '0;
    end else begin
      result.u_a  = U_W'(lag_a);
      result.u_b  = U_W'(lag_b);
      result.w_sq = lag_a * lag_a + lag_b * lag_b;
    end
    result.coef_idx = last ? COEF_IDX_W'(m) : COEF_IDX_W'({pass, 1'b0});
    return result;
  endfunction

  // radix-16 digit: the largest k with diff[k] = x - k D not negative
  function automatic logic [3:0] pick(input diffs_t diff);
    logic [3:0] digit;
    digit = '0;
    for (int k = 1; k < 16; k++) begin
      if (!diff[k][DIV_X_W]) begin
        digit = 4'(k);
      end
    end
    return digit;
  endfunction

  function automatic diffs_t div_diffs(input logic [D_W-1:0] rem, input logic [D_W-1:0] d);
    diffs_t diff;
    for (int k = 0; k < 16; k++) begin
      diff[k] = {1'b0, rem, 4'b0} - (DIV_X_W + 1)'(k) * (DIV_X_W + 1)'(d);
    end
    return diff;
  endfunction

  // stage 0: common shift from C(0)
  logic [SHIFT_W-1:0] shift;
  logic [  C0N_W-1:0] c0n;

  always_comb begin
    shift = '0;
    for (int b = C0N_W; b < C0_W; b++) begin
      if (i_c0[b]) begin
        shift = SHIFT_W'(b - C0N_W + 1);
      end
    end
  end

  assign c0n = C0N_W'(i_c0 >> shift);

  function automatic logic signed [CORDIC_X_W-1:0] normalize(input logic signed [ACC_W-1:0] value,
                                                             input logic [SHIFT_W-1:0] amount);
    return CORDIC_X_W'(value >>> amount);
  endfunction

  logic signed [CORDIC_X_W-1:0] x_a;
  logic signed [CORDIC_X_W-1:0] y_a;
  logic signed [CORDIC_X_W-1:0] x_b;
  logic signed [CORDIC_X_W-1:0] y_b;

  assign x_a = normalize(i_lag_a.i, shift);
  assign y_a = normalize(i_lag_a.q, shift);
  assign x_b = normalize(i_lag_b.i, shift);
  assign y_b = normalize(i_lag_b.q, shift);

  // stages 1 to 9: angle and magnitude of both lags
  logic [CORDIC_X_W-1:0] mag_a;
  logic [CORDIC_X_W-1:0] mag_b;
  angle_t phi_a;
  angle_t phi_b;

  bcr_cordic #(
      .IN_W     (CORDIC_X_W),
      .ITERS    (CORDIC_ITERS),
      .ANG_W    (ANG_W),
      .PER_STAGE(2),
      .ATAN     (ATAN)
  ) u_cordic_a (
      .i_clk  (i_clk),
      .i_x    (x_a),
      .i_y    (y_a),
      .o_mag  (mag_a),
      .o_angle(phi_a)
  );

  bcr_cordic #(
      .IN_W     (CORDIC_X_W),
      .ITERS    (CORDIC_ITERS),
      .ANG_W    (ANG_W),
      .PER_STAGE(2),
      .ATAN     (ATAN)
  ) u_cordic_b (
      .i_clk  (i_clk),
      .i_x    (x_b),
      .i_y    (y_b),
      .o_mag  (mag_b),
      .o_angle(phi_b)
  );

  // pass tags
  logic [STAGES:1] valid_r;
  pass_meta_t meta_r[1:STAGES];
  pass_weights_t weight_r[1:STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[1]   <= i_meta;
    weight_r[1] <= weights(i_meta.m, i_meta.pass, i_meta.first, i_meta.last, i_meta.b_used);
    for (int stage = 2; stage <= STAGES; stage++) begin
      meta_r[stage]   <= meta_r[stage-1];
      weight_r[stage] <= weight_r[stage-1];
    end
  end

  // quality denominator D
  logic [C0N_W-1:0] c0n_r1;
  logic [ DK_W-1:0] dk_r2;
  logic [  D_W-1:0] d_r    [3:STAGES];

  always_ff @(posedge i_clk) begin
    c0n_r1 <= c0n;
    dk_r2  <= DK_W'(c0n_r1) * DK_W'(KQ);
    d_r[3] <= D_W'(((DK_W + M_W)'(dk_r2) * (DK_W + M_W)'(meta_r[2].m)) >> KQ_FRAC);
    for (int stage = 4; stage <= STAGES; stage++) begin
      d_r[stage] <= d_r[stage-1];
    end
  end

  // coefficients of the pass
  logic [CT_W-1:0] coef_r[7:9];
  logic [CO_W-1:0] w_coef_r7;
  logic [CO_W-1:0] a_coef_r10;
  logic [CO_W-1:0] b_coef_r10;

  always_ff @(posedge i_clk) begin
    coef_r[7] <= COEF[weight_r[6].coef_idx];
    w_coef_r7 <= CO_W'((CO_W + WSQ_W)'(weight_r[6].w_sq) * (CO_W + WSQ_W)'(COEF[weight_r[6].coef_idx]));
    coef_r[8] <= coef_r[7];
    coef_r[9] <= coef_r[8];
    a_coef_r10 <= CO_W'(weight_r[9].u_a) * CO_W'(coef_r[9]);
    b_coef_r10 <= CO_W'(weight_r[9].u_b) * CO_W'(coef_r[9]);
  end

  // A pass reads the state of the pass before it in stages 7 to 9 and writes its own in stages
  // 9 to 12, so one set of registers serves while passes are SOLVE_PASS_MIN cycles apart.
  // The first pass of a job reads zeros instead.
  logic signed [LS_SUM_W-1:0] s_sum_r;
  logic signed [   PHI_W-1:0] slope_r;
  logic        [ Q_SUM_W-1:0] q_sum_r;

  // stage 7: products of the previous passes, S(2p-2) c + slope w c + rounding
  logic signed [LS_SUM_W-1:0] s_prev;
  logic signed [   PHI_W-1:0] slope_prev;
  logic signed [   NUM_W-1:0] round7;
  logic signed [   NUM_W-1:0] prior_sum;

  assign s_prev = meta_r[7].first ? '0 : s_sum_r;
  assign slope_prev = meta_r[7].first ? '0 : slope_r;
  assign round7 = meta_r[7].last ? EST_ROUND : SLOPE_ROUND;

  bcr_solve_dot #(
      .A1_W   (LS_SUM_W),
      .B1_W   (CT_W),
      .A2_W   (PHI_W),
      .B2_W   (CO_W),
      .C_W    (NUM_W),
      .OUT_W  (NUM_W),
      .A_CHUNK(22),
      .B_CHUNK(12),
      .SPLIT  (NUM_W / 2)
  ) u_prior (
      .i_clk(i_clk),
      .i_a1 (s_prev),
      .i_b1 (coef_r[7]),
      .i_a2 (slope_prev),
      .i_b2 (w_coef_r7),
      .i_c  (round7),
      .o_sum(prior_sum)
  );

  // stages 7 and 8: K = S(2p-2) + w slope and the predictions m slope
  logic signed [LS_SUM_W-1:0] ws_r8;
  logic signed [LS_SUM_W-1:0] s_prev_r8;
  logic signed [LS_SUM_W-1:0] k_r       [9:11];
  logic        [   ANG_W-1:0] pred_a_r9;
  logic        [   ANG_W-1:0] pred_b_r9;

  always_ff @(posedge i_clk) begin
    ws_r8 <= s_t'(slope_prev) * s_t'({1'b0, weight_r[7].w_sq});
    s_prev_r8 <= s_prev;
    k_r[9] <= s_prev_r8 + ws_r8;
    k_r[10] <= k_r[9];
    k_r[11] <= k_r[10];
    pred_a_r9 <= ANG_W'(weight_r[8].u_a) * ANG_W'(slope_r);
    pred_b_r9 <= ANG_W'(weight_r[8].u_b) * ANG_W'(slope_r);
  end

  // stage 9: unwrap against the prediction, 2 Phi(1) for lag 2
  angle_t delta_a;
  angle_t delta_b;
  angle_t delta_a_r10;
  angle_t delta_b_r10;
  logic signed [NUM_W-1:0] prior_r10;

  assign delta_a = phi_a - (meta_r[9].first ? '0 : pred_a_r9);
  assign delta_b = phi_b - (meta_r[9].first ? {phi_a[ANG_W-2:0], 1'b0} : pred_b_r9);

  always_ff @(posedge i_clk) begin
    delta_a_r10 <= delta_a;
    delta_b_r10 <= delta_b;
    prior_r10   <= prior_sum;
  end

  // stage 9: Q and the first quotient digit from the same operands
  logic [Q_SUM_W-1:0] q_prev;
  logic [CORDIC_X_W-1:0] mag_b_used;
  logic [Q_SUM_W-1:0] q_total;
  logic clamp;
  diffs_t diff9;

  assign q_prev = meta_r[9].first ? '0 : q_sum_r;
  assign mag_b_used = meta_r[9].b_used ? mag_b : '0;
  assign q_total = q_prev + Q_SUM_W'(mag_a) + Q_SUM_W'(mag_b_used);
  assign clamp = ((Q_SUM_W + 1)'(q_prev) + (Q_SUM_W + 1)'(mag_a) + (Q_SUM_W + 1)'(mag_b_used))
      >= (Q_SUM_W + 1)'(d_r[9]);

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      diff9[k] = ((DIV_X_W + 1)'(q_prev) << 4) + ((DIV_X_W + 1)'(mag_a) << 4)
          + ((DIV_X_W + 1)'(mag_b_used) << 4) - (DIV_X_W + 1)'(k) * (DIV_X_W + 1)'(d_r[9]);
    end
  end

  // stages 10 to 12: the other three digits
  logic [3:0] digit9;
  logic [D_W-1:0] rem_r[10:12];
  logic [3:0] quot_r10;
  logic [7:0] quot_r11;
  logic [11:0] quot_r12;
  logic clamp_r[10:12];
  logic d_zero_r[10:12];
  diffs_t diff10;
  diffs_t diff11;
  diffs_t diff12;
  logic [3:0] digit10;
  logic [3:0] digit11;
  logic [3:0] digit12;
  logic [D_W-1:0] rem13;

  assign digit9  = pick(diff9);
  assign diff10  = div_diffs(rem_r[10], d_r[10]);
  assign diff11  = div_diffs(rem_r[11], d_r[11]);
  assign diff12  = div_diffs(rem_r[12], d_r[12]);
  assign digit10 = pick(diff10);
  assign digit11 = pick(diff11);
  assign digit12 = pick(diff12);
  assign rem13   = D_W'(diff12[digit12]);

  always_ff @(posedge i_clk) begin
    rem_r[10] <= D_W'(diff9[digit9]);
    rem_r[11] <= D_W'(diff10[digit10]);
    rem_r[12] <= D_W'(diff11[digit11]);
    quot_r10 <= digit9;
    quot_r11 <= {quot_r10, digit10};
    quot_r12 <= {quot_r11, digit11};
    clamp_r[10] <= clamp;
    clamp_r[11] <= clamp_r[10];
    clamp_r[12] <= clamp_r[11];
    d_zero_r[10] <= d_r[9] == '0;
    d_zero_r[11] <= d_zero_r[10];
    d_zero_r[12] <= d_zero_r[11];
  end

  // stages 10 and 11: S(2p) = K + (2p-1) delta_a + 2p delta_b
  logic signed [V_W-1:0] v_r11;

  always_ff @(posedge i_clk) begin
    v_r11 <= v_t'({1'b0, weight_r[10].u_a}) * v_t'(delta_a_r10)
        + v_t'({1'b0, weight_r[10].u_b}) * v_t'(delta_b_r10);
  end

  // stages 10 to 12: S(M) c(M) or S(2p) c(2p), rounded
  logic signed [NUM_W-1:0] num;

  bcr_solve_dot #(
      .A1_W   (ANG_W),
      .B1_W   (CO_W),
      .A2_W   (ANG_W),
      .B2_W   (CO_W),
      .C_W    (NUM_W),
      .OUT_W  (NUM_W),
      .A_CHUNK(ANG_W / 2),
      .B_CHUNK(12),
      .SPLIT  (NUM_W / 2)
  ) u_final (
      .i_clk(i_clk),
      .i_a1 (delta_a_r10),
      .i_b1 (a_coef_r10),
      .i_a2 (delta_b_r10),
      .i_b2 (b_coef_r10),
      .i_c  (prior_r10),
      .o_sum(num)
  );

  logic signed [NUM_W-1:0] est_wide;
  logic [EST_W-1:0] est;

  assign est_wide = num >>> STEP_SHIFT;

  always_comb begin
    if (est_wide > EST_HIGH) begin
      est = EST_W'(EST_HIGH);
    end else if (est_wide < EST_LOW) begin
      est = EST_W'(EST_LOW);
    end else begin
      est = EST_W'(est_wide);
    end
  end

  // state for the next pass
  always_ff @(posedge i_clk) begin
    if (valid_r[9]) begin
      q_sum_r <= q_total;
    end
    if (valid_r[11]) begin
      s_sum_r <= k_r[11] + LS_SUM_W'(v_r11);
    end
    if (valid_r[12]) begin
      slope_r <= PHI_W'(num >>> SLOPE_SHIFT);
    end
  end

  // estimate of the job
  logic [QUAL_W-1:0] quotient;

  assign quotient = {quot_r12, digit12};

  always_comb begin
    o_done_valid = valid_r[STAGES] && meta_r[STAGES].last;
    o_done.seq = meta_r[STAGES].seq;
    o_done.est = est;
    o_done.d_zero = d_zero_r[12];
    o_done.exact = !clamp_r[12] && (rem13 == '0);
    if (d_zero_r[12]) begin
      o_done.quality = '0;
    end else if (clamp_r[12]) begin
      o_done.quality = '1;
    end else begin
      o_done.quality = quotient;
    end
  end

  // checks
  logic [$clog2(SOLVE_PASS_MIN+1)-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '1;
    end else if (i_valid) begin
      gap_r <= '0;
    end else if (int'(gap_r) < SOLVE_PASS_MIN) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  logic signed [NUM_W-1:0] slope_wide;
  assign slope_wide = num >>> SLOPE_SHIFT;

  initial begin
    assert (DIGITS == 4)
    else $error("bcr_solve_pass: the quotient takes four radix-16 digits");
  end

  property p_pass_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> int'(gap_r) + 1 >= SOLVE_PASS_MIN;
  endproperty

  property p_slope_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES] && !meta_r[STAGES].last |-> slope_wide == NUM_W'(PHI_W'(slope_wide));
  endproperty

  property p_est_reach;
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES] && meta_r[STAGES].last && (STEP_SHIFT >= EST_SHIFT) |->
        est_wide <= EST_REACH && est_wide >= -EST_REACH;
  endproperty

  a_pass_spacing :
  assert property (p_pass_spacing);
  a_slope_range :
  assert property (p_slope_range);
  a_est_reach :
  assert property (p_est_reach);

endmodule
