module bcr_nco_formal
  import bcr_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input beat_t      i_data,
    input side_t      i_side,
    input logic       i_res_valid,
    input res_entry_t i_res
);

  localparam int PHASE_LAT = 2;
  localparam int BEAT_SH = $clog2(LANES);
  localparam int MULTS = GROUP;
  localparam logic [EST_W-1:0] INDEX_ROUND = EST_W'(1) << (EST_W - LUT_IDX_W - 1);

  typedef logic [EST_W-1:0] phase_t;

  logic       res_pop;
  logic       out_valid;
  beat_t      out_data;
  pipe_side_t out_side;
  logic       ev_seq_err;

  bcr_nco u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_data      (i_data),
      .i_side      (i_side),
      .i_res_valid (i_res_valid),
      .i_res       (i_res),
      .o_res_pop   (res_pop),
      .o_valid     (out_valid),
      .o_data      (out_data),
      .o_side      (out_side),
      .o_ev_seq_err(ev_seq_err)
  );

  // two reset cycles, and every burst opens with its first beat
  logic [1:0] init_r = 2'b11;
  logic       seen_in_r;

  always_ff @(posedge i_clk) begin
    init_r <= {init_r[0], 1'b0};
  end

  always_comb begin
    if (init_r != 2'b00) begin
      assume (!i_rst_n);
    end
    if (i_valid && !seen_in_r) begin
      assume (i_side.first);
    end
  end

  // reference step and lane-0 phase of each beat
  phase_t                 step_r;
  phase_t                 base_r;
  phase_t                 step_in;
  phase_t                 base_in;
  logic   [PHASE_LAT-1:0] valid_d;
  logic   [PHASE_LAT-1:0] first_d;
  phase_t                 step_d      [PHASE_LAT];
  phase_t                 base_d      [PHASE_LAT];
  logic                   seen_out_r;
  phase_t                 theta0_r;
  phase_t                 step_prev_r;
  phase_t                 out_base_r;
  phase_t                 out_step_r;

  assign step_in = i_side.first ? (i_res_valid ? i_res.res.step : '0) : step_r;
  assign base_in = i_side.first ? INDEX_ROUND : base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r     <= '0;
      base_r     <= '0;
      valid_d    <= '0;
      first_d    <= '0;
      seen_in_r  <= 1'b0;
      seen_out_r <= 1'b0;
    end else begin
      if (i_valid) begin
        step_r    <= step_in;
        base_r    <= base_in + (step_in << BEAT_SH);
        seen_in_r <= 1'b1;
      end
      valid_d <= {valid_d[PHASE_LAT-2:0], i_valid};
      first_d <= {first_d[PHASE_LAT-2:0], i_valid && i_side.first};
      if (valid_d[PHASE_LAT-1]) begin
        seen_out_r <= 1'b1;
      end
    end
    step_d[0] <= step_in;
    base_d[0] <= base_in;
    step_d[1] <= step_d[0];
    base_d[1] <= base_d[0];
    if (valid_d[PHASE_LAT-1]) begin
      theta0_r    <= u_dut.phase_theta[0];
      step_prev_r <= step_d[PHASE_LAT-1];
      out_base_r  <= base_d[PHASE_LAT-1];
      out_step_r  <= step_d[PHASE_LAT-1];
    end
  end

  // state after the first reset cycle, so that short inductions start from it
  always_ff @(posedge i_clk) begin
    assert (init_r != 2'b01);
    if (init_r == 2'b10) begin
      assert (u_dut.u_phase.step_r == '0 && u_dut.u_phase.base_r == '0);
      assert (!u_dut.u_phase.s1_valid_r && !u_dut.phase_valid);
      assert (step_r == '0 && base_r == '0 && valid_d == '0 && !seen_in_r && !seen_out_r);
    end
  end

  // reachability of the continuity checks
  always_ff @(posedge i_clk) begin
    if (init_r == 2'b00) begin
      cover (valid_d[PHASE_LAT-1] && !first_d[PHASE_LAT-1] && seen_out_r && step_prev_r != '0);
      cover (valid_d[PHASE_LAT-1] && !first_d[PHASE_LAT-1] && !valid_d[0] && out_step_r[31]);
    end
  end

  // the newest beat ahead of each pipeline position
  phase_t ahead_base_in;
  phase_t ahead_step_in;

  assign ahead_base_in = valid_d[0] ? base_d[0] : (valid_d[1] ? base_d[1] : out_base_r);
  assign ahead_step_in = valid_d[0] ? step_d[0] : (valid_d[1] ? step_d[1] : out_step_r);

  always_ff @(posedge i_clk) begin
    if (init_r == 2'b00) begin
      // continuity, as the concurrent checks of bcr_nco_phase
      assert (u_dut.phase_valid == valid_d[PHASE_LAT-1]);
      if (valid_d[PHASE_LAT-1] && first_d[PHASE_LAT-1]) begin
        assert (u_dut.phase_theta[0] == INDEX_ROUND);
      end
      if (valid_d[PHASE_LAT-1] && !first_d[PHASE_LAT-1] && seen_out_r) begin
        assert (u_dut.phase_theta[0] == theta0_r + (step_prev_r << BEAT_SH));
      end
      for (int lane = 1; lane < LANES; lane++) begin
        if (valid_d[PHASE_LAT-1]) begin
          assert (u_dut.phase_theta[lane] == u_dut.phase_theta[lane-1] + step_d[PHASE_LAT-1]);
        end
      end

      // helpers that make the proof inductive
      assert (u_dut.u_phase.s1_valid_r == valid_d[0] && u_dut.u_phase.s1_first_r == first_d[0]);
      assert (u_dut.phase_first == first_d[1]);
      assert (u_dut.u_phase.step_r == step_r);
      assert (u_dut.u_phase.base_r == base_r);
      assert (u_dut.u_phase.s1_base_r == base_d[0]);
      for (int m = 0; m < MULTS; m++) begin
        assert (u_dut.u_phase.s1_mult_r[m] == step_d[0] * m);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (valid_d[1]) begin
          assert (u_dut.phase_theta[lane] == base_d[1] + step_d[1] * lane);
        end
      end
      if (seen_out_r) begin
        assert (theta0_r == out_base_r && step_prev_r == out_step_r);
      end
      assert ((first_d & ~valid_d) == '0);
      for (int stage = 0; stage < PHASE_LAT; stage++) begin
        if (first_d[stage]) begin
          assert (base_d[stage] == INDEX_ROUND);
        end
      end
      if (!seen_in_r) begin
        assert (valid_d == '0 && !seen_out_r);
      end
      if (seen_in_r && !seen_out_r) begin
        assert (valid_d[1] ? first_d[1] : (valid_d[0] && first_d[0]));
      end
      if (seen_in_r) begin
        assert (base_r == ahead_base_in + (ahead_step_in << BEAT_SH) && step_r == ahead_step_in);
      end
      if (valid_d[0] && !first_d[0]) begin
        if (valid_d[1]) begin
          assert (base_d[0] == base_d[1] + (step_d[1] << BEAT_SH) && step_d[0] == step_d[1]);
        end else begin
          assert (seen_out_r);
          assert (base_d[0] == out_base_r + (out_step_r << BEAT_SH) && step_d[0] == out_step_r);
        end
      end
      if (valid_d[1] && !first_d[1]) begin
        assert (seen_out_r);
        assert (base_d[1] == out_base_r + (out_step_r << BEAT_SH) && step_d[1] == out_step_r);
      end
    end
  end

endmodule
