module bcr_nco
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // delayed beats
    input logic  i_valid,
    input beat_t i_data,
    input side_t i_side,

    // result queue
    input  logic       i_res_valid,
    input  res_entry_t i_res,
    output logic       o_res_pop,

    // derotated beats
    output logic       o_valid,
    output beat_t      o_data,
    output pipe_side_t o_side,

    // events
    output logic o_ev_seq_err
);

  localparam int PHASE_LAT = 2;
  localparam int LUT_LAT = 1;
  localparam int ROT_LAT = 2;
  localparam int LAT = PHASE_LAT + LUT_LAT + ROT_LAT;
  localparam int DATA_LAT = PHASE_LAT + LUT_LAT;
  localparam logic [EST_W-1:0] INDEX_ROUND = EST_W'(1) << (EST_W - LUT_IDX_W - 1);

  logic                              first_beat;
  logic                              seq_err;
  result_t                           res_new;
  result_t                           res_r;
  result_t                           res_cur;
  beat_t                             in_masked;
  pipe_side_t                        in_side;

  logic                              phase_valid;
  logic                              phase_first;
  logic       [LANES-1:0][EST_W-1:0] phase_theta;
  logic       [LANES-1:0][LUT_W-1:0] lut_cos;
  logic       [LANES-1:0][LUT_W-1:0] lut_sin;

  logic       [  LAT-1:0]            stage_valid;
  pipe_side_t [  LAT-1:0]            stage_side;
  beat_t                             data_r      [DATA_LAT];
  logic                              seq_err_r;

  // result pop at the first beat
  assign first_beat = i_valid && i_side.first;
  assign o_res_pop  = first_beat && i_res_valid;
  assign res_new    = i_res_valid ? i_res.res : '0;
  assign seq_err    = first_beat && (!i_res_valid || (i_res.seq != i_side.seq));
  assign res_cur    = i_side.first ? res_new : res_r;

  always_ff @(posedge i_clk) begin
    if (first_beat) begin
      res_r <= res_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_err_r <= 1'b0;
    end else begin
      seq_err_r <= seq_err;
    end
  end

  // masked lanes enter as zero and leave as zero
  assign in_masked = mask_lanes(i_data, lane_count(i_side.last, i_side.lanes));

  always_ff @(posedge i_clk) begin
    data_r[0] <= in_masked;
    for (int stage = 1; stage < DATA_LAT; stage++) begin
      data_r[stage] <= data_r[stage-1];
    end
  end

  // valid and sideband
  assign in_side.side      = i_side;
  assign in_side.rec.slips = '0;
  assign in_side.rec.res   = i_side.last ? res_cur : '0;

  bcr_side_pipe #(
      .WIDTH($bits(pipe_side_t)),
      .DEPTH(LAT)
  ) u_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_side (in_side),
      .o_valid(stage_valid),
      .o_side (stage_side)
  );

  // phase
  bcr_nco_phase #(
      .OFFSET(INDEX_ROUND)
  ) u_phase (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_side.first),
      .i_step (res_new.step),
      .o_valid(phase_valid),
      .o_first(phase_first),
      .o_theta(phase_theta)
  );

  // lookup and derotation, x and y of a lane share the phase
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bcr_nco_lut u_lut (
        .i_clk(i_clk),
        .i_idx(phase_theta[lane][EST_W-1-:LUT_IDX_W]),
        .o_cos(lut_cos[lane]),
        .o_sin(lut_sin[lane])
    );

    bcr_nco_rot u_rot_x (
        .i_clk(i_clk),
        .i_sym(data_r[DATA_LAT-1].x[lane]),
        .i_cos(lut_cos[lane]),
        .i_sin(lut_sin[lane]),
        .o_sym(o_data.x[lane])
    );

    bcr_nco_rot u_rot_y (
        .i_clk(i_clk),
        .i_sym(data_r[DATA_LAT-1].y[lane]),
        .i_cos(lut_cos[lane]),
        .i_sin(lut_sin[lane]),
        .o_sym(o_data.y[lane])
    );
  end

  assign o_valid = stage_valid[LAT-1];
  assign o_side = stage_side[LAT-1];
  assign o_ev_seq_err = seq_err_r;

  // checks
`ifndef SYNTHESIS
  logic [LAT-1:0] chk_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= '0;
    end else begin
      chk_valid_r <= {chk_valid_r[LAT-2:0], i_valid};
    end
  end

  property p_pop_at_first;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_side.first |-> o_res_pop;
  endproperty

  property p_pop_only_first;
    @(posedge i_clk) disable iff (!i_rst_n) o_res_pop |-> i_valid && i_side.first;
  endproperty

  property p_seq_match;
    @(posedge i_clk) disable iff (!i_rst_n) o_res_pop |-> i_res.seq == i_side.seq;
  endproperty

  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid == chk_valid_r[LAT-1];
  endproperty

  property p_phase_valid;
    @(posedge i_clk) disable iff (!i_rst_n) phase_valid == chk_valid_r[PHASE_LAT-1];
  endproperty

  property p_phase_first;
    @(posedge i_clk) disable iff (!i_rst_n)
      phase_valid |-> phase_first == stage_side[PHASE_LAT-1].side.first;
  endproperty

  a_pop_at_first :
  assert property (p_pop_at_first);
  a_pop_only_first :
  assert property (p_pop_only_first);
  a_seq_match :
  assert property (p_seq_match);
  a_latency :
  assert property (p_latency);
  a_phase_valid :
  assert property (p_phase_valid);
  a_phase_first :
  assert property (p_phase_first);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mask_check
    a_masked_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && lane >= int'(lane_count(
        o_side.side.last, o_side.side.lanes
    )) |-> o_data.x[lane] == '0 && o_data.y[lane] == '0);
  end
`endif

endmodule
