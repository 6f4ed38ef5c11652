module bcr_nco_phase
  import bcr_pkg::*;
#(
    parameter logic [EST_W-1:0] OFFSET = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // one beat, step taken on the first beat of a burst
    input logic             i_valid,
    input logic             i_first,
    input logic [EST_W-1:0] i_step,

    // lane phases plus OFFSET, two cycles later
    output logic                        o_valid,
    output logic                        o_first,
    output logic [LANES-1:0][EST_W-1:0] o_theta
);

  localparam int PHASE_W = EST_W;
  localparam int MULTS = GROUP;
  localparam int MULT_SHIFT = $clog2(MULTS);
  localparam int BEAT_SHIFT = $clog2(LANES);

  typedef logic [PHASE_W-1:0] phase_t;

  // step times 0 to 7 by shift and add
  function automatic phase_t times_small(input phase_t step, input int factor);
    case (factor)
      0: return '0;
      1: return step;
      2: return step << 1;
      3: return (step << 1) + step;
      4: return step << 2;
      5: return (step << 2) + step;
      6: return (step << 2) + (step << 1);
      default: return (step << 3) - step;
    endcase
  endfunction

  phase_t step_r;
  phase_t base_r;
  phase_t step_cur;
  phase_t base_cur;

  logic   s1_valid_r;
  logic   s1_first_r;
  phase_t s1_base_r;
  phase_t s1_mult_r  [MULTS];

  // burst step and beat base
  assign step_cur = i_first ? i_step : step_r;
  assign base_cur = i_first ? OFFSET : base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      base_r <= '0;
    end else if (i_valid) begin
      step_r <= step_cur;
      base_r <= base_cur + (step_cur << BEAT_SHIFT);
    end
  end

  // multiples of the step, stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s1_first_r <= i_valid && i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_base_r <= base_cur;
    for (int m = 0; m < MULTS; m++) begin
      s1_mult_r[m] <= times_small(step_cur, m);
    end
  end

  // lane phases with one three-input add each, stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
    end else begin
      o_valid <= s1_valid_r;
      o_first <= s1_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_theta[lane] <= s1_base_r + (s1_mult_r[lane/MULTS] << MULT_SHIFT) + s1_mult_r[lane%MULTS];
    end
  end

  // checks
  initial begin
    assert (LANES >= MULTS && LANES <= MULTS * MULTS && (1 << BEAT_SHIFT) == LANES)
    else
      $error("bcr_nco_phase: LANES must be a power of two from %0d to %0d", MULTS, MULTS * MULTS);
  end

`ifndef SYNTHESIS
  // kept out of synthesis and formal reads, which take no property syntax
  phase_t chk_step_s1_r;
  phase_t chk_step_r;
  phase_t chk_theta0_r;
  phase_t chk_step_prev_r;
  logic   chk_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_seen_r <= 1'b0;
    end else if (o_valid) begin
      chk_seen_r <= 1'b1;
    end
    chk_step_s1_r <= step_cur;
    chk_step_r    <= chk_step_s1_r;
    if (o_valid) begin
      chk_theta0_r    <= o_theta[0];
      chk_step_prev_r <= chk_step_r;
    end
  end

  property p_first_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && o_first |-> o_theta[0] == OFFSET;
  endproperty

  property p_beat_continuity;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_first && chk_seen_r |->
        o_theta[0] == chk_theta0_r + (chk_step_prev_r << BEAT_SHIFT);
  endproperty

  a_first_lane0 :
  assert property (p_first_lane0);
  a_beat_continuity :
  assert property (p_beat_continuity);

  for (genvar lane = 1; lane < LANES; lane++) begin : g_lane_check
    a_lane_offset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_theta[lane] == o_theta[lane-1] + chk_step_r);
  end
`endif

endmodule
