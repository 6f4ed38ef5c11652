module bcr_eq_taps
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  gj_out_t              i_gj,
    input  p_set_t               i_p,
    input  logic [ET_W-1:0]      i_et,
    input  logic [EQ_THR_W-1:0]  i_thr,
    output logic                 o_valid,
    output tap_set_t             o_taps,
    output logic                 o_fit_ok,
    output logic [QUAL_EQ_W-1:0] o_quality
);

  // S takes four columns of X a cycle, or eight past eight chunks so that the job stays
  // inside W_LAT; columns past DIM are zero
  localparam int CHUNKS_MAX = 8;
  localparam int LANE_GROUPS = ceil_div(NTAPS, CHUNKS_MAX);
  localparam int LANES_S = TRIBS * LANE_GROUPS;
  localparam int CHUNKS = ceil_div(DIM, LANES_S);
  localparam int SUM_W = bcr_eq_pkg::TAP_S_W;

  // P is taken in halves, so that every multiply is at most GJ_W x GJ_W
  localparam int P_LOW_W = P_W / 2;
  localparam int P_HIGH_W = P_W - P_LOW_W;
  localparam int XP_W = GJ_W + P_LOW_W + 1;
  localparam int XP4_W = XP_W + 2;
  localparam int XPACC_W = XP_W + $clog2(DIM);

  // S q in three chunks of S
  localparam int SQ_CHUNK = GJ_W;
  localparam int Q_W = RECIP_W + 1;
  localparam int SQP_W = SQ_CHUNK + Q_W;
  localparam int TP_W = SUM_W + Q_W;
  localparam int SW_W = $clog2(TP_W);

  // same offset as the right half of the elimination starts with
  localparam int ONE_SHIFT = GJ_W - 2;
  localparam int SW_BASE = GJ_W - 2 - TAP_FRAC + ONE_SHIFT;

  localparam int TAPS = DIM * TRIBS;
  localparam int FP_W = W_TAP + P_LOW_W + 1;
  localparam int F1_N = (TAPS + 3) / 4;
  localparam int F2_N = (F1_N + 3) / 4;
  localparam int F3_N = (F2_N + 3) / 4;
  localparam int F1_W = FP_W + 2;
  localparam int F2_W = FP_W + 4;
  localparam int F3_W = FP_W + 6;
  localparam int FS_W = FP_W + 8;
  localparam int FSUM_W = FS_W + P_LOW_W + 1;
  localparam int ER_W = max2(FSUM_W, ET_W + TAP_FRAC + 1) + 1;
  localparam int CMP_W = ER_W + 7 + 1;
  localparam int D_W = ET_W + TAP_FRAC;
  localparam int DIV_W = D_W + 2;
  localparam int ET_LOW_W = ET_W / 2;
  localparam int THR_PROD_W = ET_W + EQ_THR_W;
  localparam int DIGITS = QUAL_EQ_W / 2;
  localparam logic [QUAL_EQ_W-1:0] QUAL_MAX = '1;

  // schedule, in cycles after i_valid
  localparam int T_SEL = 0;
  localparam int T_ACC = T_SEL + 3;
  localparam int T_S = T_ACC + CHUNKS;
  localparam int T_SQ = T_S + 1;
  localparam int T_TAP = T_SQ + 5;
  localparam int T_ER = T_TAP + 6;
  localparam int T_DIV = T_ER + 1;
  localparam int T_OUT = T_DIV + 1 + DIGITS;
  localparam int CNT_W = $clog2(T_OUT + 2);

  typedef logic signed [XP_W-1:0] xp_t;
  typedef logic signed [XPACC_W-1:0] xpacc_t;
  typedef logic signed [SUM_W-1:0] s_t;
  typedef logic signed [SQP_W-1:0] sq_t;
  typedef logic signed [TP_W-1:0] tp_t;

  function automatic logic signed [P_LOW_W:0] p_low(input logic [P_LOW_W-1:0] bits);
    return signed'({1'b0, bits});
  endfunction

  function automatic logic signed [P_HIGH_W-1:0] p_high(input logic [P_HIGH_W-1:0] bits);
    return signed'(bits);
  endfunction

  // control
  logic             busy_r;
  logic [CNT_W-1:0] cnt_r;
  logic             out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      cnt_r       <= '0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= busy_r && (int'(cnt_r) == T_OUT);
      if (i_valid) begin
        busy_r <= 1'b1;
        cnt_r  <= CNT_W'(1);
      end else if (busy_r) begin
        cnt_r <= cnt_r + 1'b1;
        if (int'(cnt_r) == T_OUT) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  assign o_valid = out_valid_r;

  // inputs held for the job, taken into registers
  p_set_t                 p_r;
  logic [DIM-1:0]         ok_r;
  logic [RECIP_W-1:0]     q_r[DIM];
  logic [ET_W-1:0]        et_r;
  logic [EQ_THR_W-1:0]    thr_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      p_r   <= i_p;
      ok_r  <= i_gj.pivot_ok;
      et_r  <= i_et;
      thr_r <= i_thr;
      for (int row = 0; row < DIM; row++) begin
        q_r[row] <= i_gj.q[row];
      end
    end
  end

  // operands of one chunk
  int     chunk;
  gj_m_t  op_x_r[DIM][LANES_S];
  p_val_t op_p_r[LANES_S][TRIBS];

  // the first chunk is taken in the cycle of i_valid, straight from the held inputs
  assign chunk = i_valid ? 0 : int'(cnt_r) - T_SEL;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_S; lane++) begin
      for (int k = 0; k < CHUNKS; k++) begin
        if (chunk == k) begin
          for (int row = 0; row < DIM; row++) begin
            if (k * LANES_S + lane < DIM) begin
              op_x_r[row][lane] <= i_gj.x[row][k*LANES_S+lane];
            end else begin
              op_x_r[row][lane] <= '0;
            end
          end
          for (int c = 0; c < TRIBS; c++) begin
            if (k * LANES_S + lane < DIM) begin
              op_p_r[lane][c] <= i_p[(k*LANES_S+lane)*TRIBS+c];
            end else begin
              op_p_r[lane][c] <= '0;
            end
          end
        end
      end
    end
  end

  // S = X P, four products a row and column each cycle, by halves of P
  xp_t                     low_r[DIM][TRIBS][LANES_S];
  xp_t                     high_r[DIM][TRIBS][LANES_S];
  logic signed [XP4_W-1:0] low4_r[DIM][TRIBS][LANE_GROUPS];
  logic signed [XP4_W-1:0] high4_r[DIM][TRIBS][LANE_GROUPS];
  xpacc_t                  low_sum[DIM][TRIBS];
  xpacc_t                  high_sum[DIM][TRIBS];
  xpacc_t                  acc_low_r[DIM][TRIBS];
  xpacc_t                  acc_high_r[DIM][TRIBS];
  s_t                      s_r[DIM][TRIBS];
  logic                    acc_first;
  logic                    acc_en;

  always_comb begin
    for (int row = 0; row < DIM; row++) begin
      for (int c = 0; c < TRIBS; c++) begin
        low_sum[row][c]  = '0;
        high_sum[row][c] = '0;
        for (int group = 0; group < LANE_GROUPS; group++) begin
          low_sum[row][c]  = low_sum[row][c] + xpacc_t'(low4_r[row][c][group]);
          high_sum[row][c] = high_sum[row][c] + xpacc_t'(high4_r[row][c][group]);
        end
      end
    end
  end

  assign acc_first = busy_r && (int'(cnt_r) == T_ACC);
  assign acc_en = busy_r && (int'(cnt_r) >= T_ACC) && (int'(cnt_r) < T_ACC + CHUNKS);

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < DIM; row++) begin
      for (int c = 0; c < TRIBS; c++) begin
        for (int lane = 0; lane < LANES_S; lane++) begin
          low_r[row][c][lane]  <= xp_t'(op_x_r[row][lane]) * xp_t'(p_low(op_p_r[lane][c][P_LOW_W-1:0]));
          high_r[row][c][lane] <= xp_t'(op_x_r[row][lane]) * xp_t'(p_high(op_p_r[lane][c][P_W-1:P_LOW_W]));
        end
        for (int group = 0; group < LANE_GROUPS; group++) begin
          low4_r[row][c][group] <= XP4_W'(low_r[row][c][4*group]) +
              XP4_W'(low_r[row][c][4*group+1]) + XP4_W'(low_r[row][c][4*group+2]) +
              XP4_W'(low_r[row][c][4*group+3]);
          high4_r[row][c][group] <= XP4_W'(high_r[row][c][4*group]) +
              XP4_W'(high_r[row][c][4*group+1]) + XP4_W'(high_r[row][c][4*group+2]) +
              XP4_W'(high_r[row][c][4*group+3]);
        end
        if (acc_first) begin
          acc_low_r[row][c]  <= low_sum[row][c];
          acc_high_r[row][c] <= high_sum[row][c];
        end else if (acc_en) begin
          acc_low_r[row][c]  <= acc_low_r[row][c] + low_sum[row][c];
          acc_high_r[row][c] <= acc_high_r[row][c] + high_sum[row][c];
        end
        s_r[row][c] <= (s_t'(acc_high_r[row][c]) <<< P_LOW_W) + s_t'(acc_low_r[row][c]);
      end
    end
  end

  // row shifts
  logic [SW_W-1:0] sw_r[DIM];
  int              sw_value[DIM];

  always_comb begin
    for (int row = 0; row < DIM; row++) begin
      sw_value[row] = SW_BASE + int'(i_gj.nb[row]) + int'(i_gj.sh0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int row = 0; row < DIM; row++) begin
        sw_r[row] <= SW_W'(sw_value[row] - 1);
      end
    end
  end

  // taps, S q from three chunks of S
  sq_t  sq_r[DIM][TRIBS][3];
  logic signed [SQP_W:0] mid_r[DIM][TRIBS];
  logic [SQ_CHUNK-1:0]  low_bits_r[DIM][TRIBS];
  tp_t  tprod_r[DIM][TRIBS];
  tp_t  tshift_r[DIM][TRIBS];
  tap_t tap_r[DIM][TRIBS];
  tap_t tap_value[DIM][TRIBS];
  tp_t  rounded[DIM][TRIBS];
  logic signed [SQP_W:0] top_sum[DIM][TRIBS];

  function automatic tap_t sat_tap(input tp_t value);
    if (value > tp_t'((1 << (W_TAP - 1)) - 1)) begin
      return tap_t'((1 << (W_TAP - 1)) - 1);
    end
    if (value < -tp_t'(1 << (W_TAP - 1))) begin
      return tap_t'(-(1 << (W_TAP - 1)));
    end
    return tap_t'(value);
  endfunction

  function automatic sq_t s_chunk(input s_t value, input int index);
    if (index == 2) begin
      return sq_t'(signed'(value[SUM_W-1:2*SQ_CHUNK]));
    end
    return sq_t'(signed'({1'b0, value[index*SQ_CHUNK+:SQ_CHUNK]}));
  endfunction

  always_comb begin
    for (int row = 0; row < DIM; row++) begin
      for (int c = 0; c < TRIBS; c++) begin
        top_sum[row][c] = (SQP_W + 1)'(sq_r[row][c][2]) + (mid_r[row][c] >>> SQ_CHUNK);
        rounded[row][c] = (tshift_r[row][c] + tp_t'(1)) >>> 1;
        tap_value[row][c] = ok_r[row] ? sat_tap(rounded[row][c]) : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < DIM; row++) begin
      for (int c = 0; c < TRIBS; c++) begin
        for (int part = 0; part < 3; part++) begin
          sq_r[row][c][part] <= s_chunk(s_r[row][c], part) * sq_t'(signed'({1'b0, q_r[row]}));
        end
        mid_r[row][c] <= (SQP_W + 1)'(sq_r[row][c][1]) + (SQP_W + 1)'(sq_r[row][c][0] >>> SQ_CHUNK);
        low_bits_r[row][c] <= sq_r[row][c][0][SQ_CHUNK-1:0];
        tprod_r[row][c] <= tp_t'({top_sum[row][c], mid_r[row][c][SQ_CHUNK-1:0],
                                  low_bits_r[row][c]});
        tshift_r[row][c] <= tprod_r[row][c] >>> sw_r[row];
        tap_r[row][c] <= tap_value[row][c];
      end
    end
  end

  // F, the sum of W P, by halves of P in trees of four-input adds
  logic signed [  FP_W-1:0] fprod_r[2][TAPS];
  logic signed [  F1_W-1:0] f1_r[2][F1_N];
  logic signed [  F2_W-1:0] f2_r[2][F2_N];
  logic signed [  F3_W-1:0] f3_r[2][F3_N];
  logic signed [  FS_W-1:0] fs_r[2];
  logic signed [FSUM_W-1:0] fsum_r;
  logic signed [  F1_W-1:0] f1[2][F1_N];
  logic signed [  F2_W-1:0] f2[2][F2_N];
  logic signed [  F3_W-1:0] f3[2][F3_N];
  logic signed [  FS_W-1:0] fs[2];

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int group = 0; group < F1_N; group++) begin
        f1[half][group] = '0;
        for (int part = 0; part < 4; part++) begin
          if (group * 4 + part < TAPS) begin
            f1[half][group] = f1[half][group] + F1_W'(fprod_r[half][group*4+part]);
          end
        end
      end
      for (int group = 0; group < F2_N; group++) begin
        f2[half][group] = '0;
        for (int part = 0; part < 4; part++) begin
          if (group * 4 + part < F1_N) begin
            f2[half][group] = f2[half][group] + F2_W'(f1_r[half][group*4+part]);
          end
        end
      end
      for (int group = 0; group < F3_N; group++) begin
        f3[half][group] = '0;
        for (int part = 0; part < 4; part++) begin
          if (group * 4 + part < F2_N) begin
            f3[half][group] = f3[half][group] + F3_W'(f2_r[half][group*4+part]);
          end
        end
      end
      fs[half] = '0;
      for (int part = 0; part < F3_N; part++) begin
        fs[half] = fs[half] + FS_W'(f3_r[half][part]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < DIM; row++) begin
      for (int c = 0; c < TRIBS; c++) begin
        fprod_r[0][row*TRIBS+c] <= FP_W'(tap_r[row][c]) * FP_W'(p_low(p_r[row*TRIBS+c][P_LOW_W-1:0]));
        fprod_r[1][row*TRIBS+c] <= FP_W'(tap_r[row][c]) * FP_W'(p_high(p_r[row*TRIBS+c][P_W-1:P_LOW_W]));
      end
    end
    f1_r   <= f1;
    f2_r   <= f2;
    f3_r   <= f3;
    fs_r   <= fs;
    fsum_r <= (FSUM_W'(fs_r[1]) <<< P_LOW_W) + FSUM_W'(fs_r[0]);
  end

  // residual
  logic signed [ER_W-1:0] er_r;
  logic        [ D_W-1:0] et_scaled;
  logic        [THR_PROD_W-1:0] thr_low_r;
  logic        [THR_PROD_W-1:0] thr_high_r;
  logic        [THR_PROD_W-1:0] thr_et_r;

  assign et_scaled = D_W'(et_r) << TAP_FRAC;

  always_ff @(posedge i_clk) begin
    er_r       <= ER_W'(signed'({1'b0, et_scaled})) - ER_W'(fsum_r);
    thr_low_r  <= THR_PROD_W'(et_r[ET_LOW_W-1:0]) * THR_PROD_W'(thr_r);
    thr_high_r <= THR_PROD_W'(et_r[ET_W-1:ET_LOW_W]) * THR_PROD_W'(thr_r);
    thr_et_r   <= (thr_high_r << ET_LOW_W) + thr_low_r;
  end

  // quality by restoring division, two quotient bits a cycle
  logic                    fit_r;
  logic                    div_load;
  logic                    div_en;
  logic                    qual_max_r;
  logic                    qual_zero_r;
  logic [       DIV_W-1:0] rem_r;
  logic [   QUAL_EQ_W-1:0] quo_r;
  logic                    er_pos;
  logic                    er_big;
  logic signed [CMP_W-1:0] er_cmp;
  logic signed [CMP_W-1:0] thr_cmp;
  logic [       DIV_W-1:0] rem4;
  logic [       DIV_W-1:0] d1;
  logic [       DIV_W-1:0] d2;
  logic [       DIV_W-1:0] d3;

  assign div_load = busy_r && (int'(cnt_r) == T_DIV);
  assign div_en = busy_r && (int'(cnt_r) > T_DIV) && (int'(cnt_r) <= T_DIV + DIGITS);
  assign er_pos = (er_r > 0);
  assign er_big = (er_r >= ER_W'(signed'({1'b0, et_scaled})));
  assign er_cmp = CMP_W'(er_r) <<< 7;
  assign thr_cmp = CMP_W'(signed'({1'b0, thr_et_r}));
  assign rem4 = rem_r << 2;
  assign d1 = DIV_W'(et_scaled);
  assign d2 = DIV_W'(et_scaled) << 1;
  assign d3 = d1 + d2;

  always_ff @(posedge i_clk) begin
    if (div_load) begin
      fit_r       <= (&ok_r) && (et_r != '0) && (er_cmp < thr_cmp);
      qual_max_r  <= (et_r == '0) || er_big;
      qual_zero_r <= !er_pos;
      rem_r       <= DIV_W'(er_r);
      quo_r       <= '0;
    end else if (div_en) begin
      if (rem4 >= d3) begin
        rem_r <= rem4 - d3;
        quo_r <= {quo_r[QUAL_EQ_W-3:0], 2'd3};
      end else if (rem4 >= d2) begin
        rem_r <= rem4 - d2;
        quo_r <= {quo_r[QUAL_EQ_W-3:0], 2'd2};
      end else if (rem4 >= d1) begin
        rem_r <= rem4 - d1;
        quo_r <= {quo_r[QUAL_EQ_W-3:0], 2'd1};
      end else begin
        rem_r <= rem4;
        quo_r <= {quo_r[QUAL_EQ_W-3:0], 2'd0};
      end
    end
  end

  // result
  tap_set_t             taps_r;
  logic                 fit_ok_r;
  logic [QUAL_EQ_W-1:0] quality_r;

  always_ff @(posedge i_clk) begin
    if (busy_r && (int'(cnt_r) == T_OUT)) begin
      for (int out = 0; out < TRIBS; out++) begin
        for (int in = 0; in < TRIBS; in++) begin
          for (int n = 0; n < NTAPS; n++) begin
            taps_r[tap_index(out, in, n)] <= tap_r[in*NTAPS+n][out];
          end
        end
      end
      fit_ok_r <= fit_r;
      if (qual_max_r) begin
        quality_r <= QUAL_MAX;
      end else if (qual_zero_r) begin
        quality_r <= '0;
      end else begin
        quality_r <= quo_r;
      end
    end
  end

  assign o_taps    = taps_r;
  assign o_fit_ok  = fit_ok_r;
  assign o_quality = quality_r;

  // checks
  localparam int LAT_W = $clog2(W_LAT + 1);

  logic [LAT_W-1:0] age_r;
  logic signed [SUM_W:0] acc_wide[DIM][TRIBS];
  logic [DIM-1:0][TRIBS-1:0] acc_fits;
  logic [DIM-1:0] shift_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (i_valid) begin
      age_r <= LAT_W'(1);
    end else if (busy_r && (int'(age_r) < W_LAT)) begin
      age_r <= age_r + 1'b1;
    end
  end

  always_comb begin
    for (int row = 0; row < DIM; row++) begin
      for (int c = 0; c < TRIBS; c++) begin
        acc_wide[row][c] = ((SUM_W + 1)'(acc_high_r[row][c]) <<< P_LOW_W) +
            (SUM_W + 1)'(acc_low_r[row][c]);
        acc_fits[row][c] = (acc_wide[row][c][SUM_W] == acc_wide[row][c][SUM_W-1]);
      end
      shift_ok[row] = !i_gj.pivot_ok[row] || ((sw_value[row] >= 1) && (sw_value[row] < TP_W));
    end
  end

  property p_no_valid_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r;
  endproperty

  property p_out_in_job;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !busy_r && (int'(age_r) < W_LAT);
  endproperty

  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> int'(age_r) < W_LAT;
  endproperty

  property p_inputs_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    busy_r && !i_valid |-> $stable(i_gj) && $stable(i_p) && $stable(i_et) && $stable(i_thr);
  endproperty

  property p_s_headroom;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r && (int'(cnt_r) == T_S) |-> &acc_fits;
  endproperty

  property p_f_headroom;
    @(posedge i_clk) disable iff (!i_rst_n)
    busy_r && (int'(cnt_r) == T_ER) |-> ((FSUM_W + 1)'(fsum_r) >= -((FSUM_W + 1)'(1) <<< (F_W - 1)))
        && ((FSUM_W + 1)'(fsum_r) < ((FSUM_W + 1)'(1) <<< (F_W - 1)));
  endproperty

  property p_shift_range;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> &shift_ok;
  endproperty

  property p_remainder;
    @(posedge i_clk) disable iff (!i_rst_n) div_en && !qual_max_r && !qual_zero_r |-> rem_r < d1;
  endproperty

  a_no_valid_while_busy :
  assert property (p_no_valid_while_busy);
  a_out_in_job :
  assert property (p_out_in_job);
  a_latency :
  assert property (p_latency);
  a_inputs_held :
  assert property (p_inputs_held);
  a_s_headroom :
  assert property (p_s_headroom);
  a_f_headroom :
  assert property (p_f_headroom);
  a_shift_range :
  assert property (p_shift_range);
  a_remainder :
  assert property (p_remainder);

endmodule
