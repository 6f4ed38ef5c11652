module bcr_cpe_track
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // group phases of one polarization
    input logic                        i_valid,
    input logic                        i_first,
    input logic [GROUPS-1:0]           i_group_valid,
    input logic [GROUPS-1:0][PA_W-1:0] i_theta4,

    // suspected slips, one cycle later
    output logic [GROUPS-1:0] o_slip,

    // lookup index of each group, three cycles later
    output logic [GROUPS-1:0][LUT_IDX_W-1:0] o_index
);

  localparam int INDEX_SHIFT = TRACK_W - LUT_IDX_W;
  localparam logic [TRACK_W-1:0] INDEX_ROUND = TRACK_W'(1) << (INDEX_SHIFT - 1);
  localparam logic signed [PA_W-1:0] SLIP_MAX = PA_W'(SLIP_LIMIT);
  localparam int LEVELS = $clog2(GROUPS);

  typedef logic [TRACK_W-1:0] track_t;

  logic [PA_W-1:0] prev_theta4_r;
  logic [PA_W-1:0] prev_theta4;
  logic [GROUPS-1:0][PA_W-1:0] step;
  logic [GROUPS-1:0] slip;

  logic step_valid_r;
  logic step_first_r;
  logic [GROUPS-1:0][PA_W-1:0] step_r;

  logic prefix_valid_r;
  logic prefix_first_r;
  track_t prefix[LEVELS+1][GROUPS];
  track_t prefix_r[GROUPS];

  track_t track_r;
  track_t track_base;

  // wrapped group steps
  assign prev_theta4 = i_first ? '0 : prev_theta4_r;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic signed [PA_W-1:0] diff;
      diff = (group == 0) ? i_theta4[0] - prev_theta4 : i_theta4[group] - i_theta4[group-1];
      step[group] = i_group_valid[group] ? diff : '0;
      slip[group] = i_valid && i_group_valid[group] && !(i_first && group == 0) &&
          (diff > SLIP_MAX || diff < -SLIP_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_theta4_r <= '0;
      step_valid_r  <= 1'b0;
      step_first_r  <= 1'b0;
      o_slip        <= '0;
    end else begin
      if (i_valid) begin
        prev_theta4_r <= i_theta4[GROUPS-1];
      end
      step_valid_r <= i_valid;
      step_first_r <= i_valid && i_first;
      o_slip       <= slip;
    end
  end

  always_ff @(posedge i_clk) begin
    step_r <= step;
  end

  // prefix sums of the steps
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      prefix[0][group] = TRACK_W'($signed(step_r[group]));
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (group >= (1 << level)) begin
          prefix[level+1][group] = prefix[level][group] + prefix[level][group-(1<<level)];
        end else begin
          prefix[level+1][group] = prefix[level][group];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefix_valid_r <= 1'b0;
      prefix_first_r <= 1'b0;
    end else begin
      prefix_valid_r <= step_valid_r;
      prefix_first_r <= step_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      prefix_r[group] <= prefix[LEVELS][group];
    end
  end

  // track update, the only add from beat to beat
  assign track_base = prefix_first_r ? '0 : track_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= '0;
    end else if (prefix_valid_r) begin
      track_r <= track_base + prefix_r[GROUPS-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      o_index[group] <= LUT_IDX_W'((track_base + prefix_r[group] + INDEX_ROUND) >> INDEX_SHIFT);
    end
  end

`ifndef SYNTHESIS
  // kept out of synthesis and formal reads, which take no property syntax
  typedef logic [PA_W-1:0] theta4_t;

  function automatic track_t group_step(input theta4_t to, input theta4_t from);
    theta4_t diff;
    diff = to - from;
    return TRACK_W'($signed(diff));
  endfunction

  theta4_t              chk_theta4_step_r  [GROUPS];
  theta4_t              chk_theta4_prefix_r[GROUPS];
  logic    [GROUPS-1:0] chk_valid_step_r;
  logic    [GROUPS-1:0] chk_valid_prefix_r;
  track_t               chk_track          [GROUPS];
  track_t               chk_last_track_r;
  theta4_t              chk_last_theta4_r;
  logic                 chk_seen_r;
  track_t               chk_start;
  track_t               chk_within         [GROUPS];
  track_t               chk_across;

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      chk_theta4_step_r[group]   <= i_theta4[group];
      chk_theta4_prefix_r[group] <= chk_theta4_step_r[group];
    end
    chk_valid_step_r   <= i_group_valid;
    chk_valid_prefix_r <= chk_valid_step_r;
    if (prefix_valid_r) begin
      chk_last_track_r  <= chk_track[GROUPS-1];
      chk_last_theta4_r <= chk_theta4_prefix_r[GROUPS-1];
    end
    if (!i_rst_n) begin
      chk_seen_r <= 1'b0;
    end else if (prefix_valid_r) begin
      chk_seen_r <= 1'b1;
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      chk_track[group] = track_base + prefix_r[group];
    end
  end

  always_comb begin
    chk_within[0] = '0;
    for (int group = 1; group < GROUPS; group++) begin
      chk_within[group] = chk_valid_prefix_r[group] ?
          group_step(chk_theta4_prefix_r[group], chk_theta4_prefix_r[group-1]) : '0;
    end
  end

  assign chk_start  = TRACK_W'($signed(chk_theta4_prefix_r[0]));
  assign chk_across = chk_last_track_r + group_step(chk_theta4_prefix_r[0], chk_last_theta4_r);

  property p_track_start;
    @(posedge i_clk) disable iff (!i_rst_n)
      prefix_valid_r && prefix_first_r |-> chk_track[0] == chk_start;
  endproperty

  property p_track_across_beats;
    @(posedge i_clk) disable iff (!i_rst_n)
      prefix_valid_r && !prefix_first_r && chk_seen_r |-> chk_track[0] == chk_across;
  endproperty

  property p_group0_valid;
    @(posedge i_clk) disable iff (!i_rst_n) prefix_valid_r |-> chk_valid_prefix_r[0];
  endproperty

  a_track_start :
  assert property (p_track_start);
  a_track_across_beats :
  assert property (p_track_across_beats);
  a_group0_valid :
  assert property (p_group0_valid);

  for (genvar group = 1; group < GROUPS; group++) begin : g_track_check
    a_track_within_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prefix_valid_r |-> chk_track[group] == chk_track[group-1] + chk_within[group]);
  end
`endif

endmodule
