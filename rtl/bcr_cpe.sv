module bcr_cpe
  import bcr_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic [L_W-1:0] i_cpe_l,

    input logic       i_valid,
    input beat_t      i_data,
    input pipe_side_t i_side,

    output logic       o_valid,
    output beat_t      o_data,
    output pipe_side_t o_side,

    // events
    output logic              o_ev_slips_valid,
    output logic [SLIP_W-1:0] o_ev_slips
);

  // window geometry, in lanes around the beat
  localparam int CENTER = 3;
  localparam int TERMS = 2 * L_MAX + 1;
  localparam int BACK = L_MAX - CENTER;
  localparam int AHEAD = L_MAX + CENTER - GROUP + 1;
  localparam int SPAN = BACK + LANES + AHEAD;

  // cordic
  localparam int ITERS_PER_STAGE = 2;
  localparam cpe_atan_t CORDIC_ATAN = cpe_atan_t'(atan_pack(PA_W, CPE_ITERS));

  // the negation and the gain of about 1.65 on a vector of up to sqrt(2) full scale
  localparam int VECTOR_W = WSUM_W + 2;

  // pipeline, in cycles from the input
  localparam int POW_LAT = 2;
  localparam int WSUM_LAT = 2;
  localparam int CORDIC_LAT = 1 + CPE_ITERS / ITERS_PER_STAGE;
  localparam int TRACK_LAT = 3;
  localparam int LUT_LAT = 1;
  localparam int ROT_LAT = 2;
  localparam int WIN_AT = POW_LAT + 1;
  localparam int TRACK_AT = WIN_AT + WSUM_LAT + CORDIC_LAT;
  localparam int SLIP_AT = TRACK_AT + 1;
  localparam int DATA_AT = TRACK_AT + TRACK_LAT + LUT_LAT;
  localparam int LAT = DATA_AT + ROT_LAT;

  localparam int SLIP_SUM_W = $clog2(2 * GROUPS + 1);

  typedef struct packed {
    logic [L_W-1:0]        l;
    logic [LANE_CNT_W-1:0] count;
    logic                  last;
    logic                  first;
  } ctl_t;

  typedef struct packed {
    pipe_side_t side;
    beat_t      data;
  } store_t;

  logic        [       L_W-1:0]                l_r;
  ctl_t                                        in_ctl;
  beat_t                                       in_masked;
  logic        [       LAT-1:0]                stage_valid;
  ctl_t        [       LAT-1:0]                stage_ctl;

  zlanes_t                                     z_new_x;
  zlanes_t                                     z_new_y;
  zlanes_t                                     z_cur_x_r;
  zlanes_t                                     z_cur_y_r;
  zc_t         [      BACK-1:0]                z_prev_x_r;
  zc_t         [      BACK-1:0]                z_prev_y_r;
  zc_t         [      SPAN-1:0]                span_x;
  zc_t         [      SPAN-1:0]                span_y;
  ctl_t                                        win_cur;
  logic        [LANE_CNT_W-1:0]                prev_count;
  logic        [LANE_CNT_W-1:0]                next_count;
  logic                                        prev_ok;
  logic                                        next_ok;
  logic        [      SPAN-1:0]                span_valid;
  logic        [     TERMS-1:0]                in_window;
  logic        [    GROUPS-1:0][    TERMS-1:0] take;
  logic        [    GROUPS-1:0][    TERMS-1:0] take_r;

  logic signed [    GROUPS-1:0][   WSUM_W-1:0] neg_re_x;
  logic signed [    GROUPS-1:0][   WSUM_W-1:0] neg_im_x;
  logic signed [    GROUPS-1:0][   WSUM_W-1:0] neg_re_y;
  logic signed [    GROUPS-1:0][   WSUM_W-1:0] neg_im_y;
  logic        [    GROUPS-1:0][     PA_W-1:0] theta4_x;
  logic        [    GROUPS-1:0][     PA_W-1:0] theta4_y;
  logic        [    GROUPS-1:0]                group_valid;
  logic        [    GROUPS-1:0]                slip_x;
  logic        [    GROUPS-1:0]                slip_y;
  logic        [    GROUPS-1:0][LUT_IDX_W-1:0] index_x;
  logic        [    GROUPS-1:0][LUT_IDX_W-1:0] index_y;
  logic        [    GROUPS-1:0][    LUT_W-1:0] cos_x;
  logic        [    GROUPS-1:0][    LUT_W-1:0] sin_x;
  logic        [    GROUPS-1:0][    LUT_W-1:0] cos_y;
  logic        [    GROUPS-1:0][    LUT_W-1:0] sin_y;

  logic        [SLIP_SUM_W-1:0]                beat_slips;
  logic        [    SLIP_W-1:0]                burst_slips;
  logic        [    SLIP_W-1:0]                slips_r;
  logic        [    SLIP_W-1:0]                slips_q     [DATA_AT-SLIP_AT+1];

  store_t                                      store_in;
  store_t                                      store_out;
  pipe_side_t                                  side_r;
  pipe_side_t                                  side_out_r;

  // burst settings at the first beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_r <= L_W'(L_RESET);
    end else if (i_valid && i_side.side.first) begin
      l_r <= i_cpe_l;
    end
  end

  assign in_ctl.first = i_side.side.first;
  assign in_ctl.last  = i_side.side.last;
  assign in_ctl.count = lane_count(i_side.side.last, i_side.side.lanes);
  assign in_ctl.l     = i_side.side.first ? i_cpe_l : l_r;
  assign in_masked    = mask_lanes(i_data, in_ctl.count);

  // control pipeline
  bcr_side_pipe #(
      .WIDTH($bits(ctl_t)),
      .DEPTH(LAT)
  ) u_ctl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_side (in_ctl),
      .o_valid(stage_valid),
      .o_side (stage_ctl)
  );

  // fourth powers
  for (genvar lane = 0; lane < LANES; lane++) begin : g_pow
    bcr_cpe_pow4 u_pow_x (
        .i_clk(i_clk),
        .i_sym(in_masked.x[lane]),
        .o_z  (z_new_x[lane])
    );

    bcr_cpe_pow4 u_pow_y (
        .i_clk(i_clk),
        .i_sym(in_masked.y[lane]),
        .o_z  (z_new_y[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    z_cur_x_r  <= z_new_x;
    z_cur_y_r  <= z_new_y;
    z_prev_x_r <= z_cur_x_r[LANES-1-:BACK];
    z_prev_y_r <= z_cur_y_r[LANES-1-:BACK];
  end

  assign span_x   = {z_new_x[AHEAD-1:0], z_cur_x_r, z_prev_x_r};
  assign span_y   = {z_new_y[AHEAD-1:0], z_cur_y_r, z_prev_y_r};

  // take mask of the previous, current and next beat of the same burst
  // The mask is decoded a stage early and registered, because the decode and the window sum do
  // not fit in one cycle together.
  assign win_cur    = stage_ctl[WIN_AT-2];
  assign prev_count = stage_ctl[WIN_AT-1].count;
  assign next_count = stage_ctl[WIN_AT-3].count;
  assign prev_ok    = !win_cur.first && stage_valid[WIN_AT-1] && !stage_ctl[WIN_AT-1].last;
  assign next_ok    = !win_cur.last && stage_valid[WIN_AT-3] && !stage_ctl[WIN_AT-3].first;

  always_comb begin
    for (int pos = 0; pos < BACK; pos++) begin
      span_valid[pos] = prev_ok && (LANES - BACK + pos < int'(prev_count));
    end
    for (int pos = 0; pos < LANES; pos++) begin
      span_valid[BACK+pos] = (pos < int'(win_cur.count));
    end
    for (int pos = 0; pos < AHEAD; pos++) begin
      span_valid[BACK+LANES+pos] = next_ok && (pos < int'(next_count));
    end
    for (int term = 0; term < TERMS; term++) begin
      in_window[term] = (term >= L_MAX - int'(win_cur.l)) && (term <= L_MAX + int'(win_cur.l));
    end
    for (int group = 0; group < GROUPS; group++) begin
      take[group] = span_valid[GROUP*group+:TERMS] & in_window;
    end
  end

  always_ff @(posedge i_clk) begin
    take_r <= take;
  end

  // window sums, angles and tracks per group
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int FIRST_POS = GROUP * group;

    bcr_cpe_wsum u_wsum_x (
        .i_clk   (i_clk),
        .i_z     (span_x[FIRST_POS+:TERMS]),
        .i_take  (take_r[group]),
        .o_neg_re(neg_re_x[group]),
        .o_neg_im(neg_im_x[group])
    );

    bcr_cpe_wsum u_wsum_y (
        .i_clk   (i_clk),
        .i_z     (span_y[FIRST_POS+:TERMS]),
        .i_take  (take_r[group]),
        .o_neg_re(neg_re_y[group]),
        .o_neg_im(neg_im_y[group])
    );

    bcr_cordic #(
        .IN_W     (WSUM_W),
        .WIDTH    (VECTOR_W),
        .ITERS    (CPE_ITERS),
        .ANG_W    (PA_W),
        .PER_STAGE(ITERS_PER_STAGE),
        .ATAN     (CORDIC_ATAN)
    ) u_cordic_x (
        .i_clk  (i_clk),
        .i_x    (neg_re_x[group]),
        .i_y    (neg_im_x[group]),
        .o_mag  (),
        .o_angle(theta4_x[group])
    );

    bcr_cordic #(
        .IN_W     (WSUM_W),
        .WIDTH    (VECTOR_W),
        .ITERS    (CPE_ITERS),
        .ANG_W    (PA_W),
        .PER_STAGE(ITERS_PER_STAGE),
        .ATAN     (CORDIC_ATAN)
    ) u_cordic_y (
        .i_clk  (i_clk),
        .i_x    (neg_re_y[group]),
        .i_y    (neg_im_y[group]),
        .o_mag  (),
        .o_angle(theta4_y[group])
    );

    assign group_valid[group] = (GROUP * group < int'(stage_ctl[TRACK_AT-1].count));
  end

  bcr_cpe_track u_track_x (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (stage_valid[TRACK_AT-1]),
      .i_first      (stage_ctl[TRACK_AT-1].first),
      .i_group_valid(group_valid),
      .i_theta4     (theta4_x),
      .o_slip       (slip_x),
      .o_index      (index_x)
  );

  bcr_cpe_track u_track_y (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (stage_valid[TRACK_AT-1]),
      .i_first      (stage_ctl[TRACK_AT-1].first),
      .i_group_valid(group_valid),
      .i_theta4     (theta4_y),
      .o_slip       (slip_y),
      .o_index      (index_y)
  );

  // slip count of the burst, saturating
  always_comb begin
    logic [SLIP_W:0] total;
    beat_slips = '0;
    for (int group = 0; group < GROUPS; group++) begin
      beat_slips = beat_slips + SLIP_SUM_W'(slip_x[group]) + SLIP_SUM_W'(slip_y[group]);
    end
    total = (stage_ctl[SLIP_AT-1].first ? '0 : {1'b0, slips_r}) + (SLIP_W + 1)'(beat_slips);
    burst_slips = total[SLIP_W] ? '1 : total[SLIP_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slips_r <= '0;
    end else if (stage_valid[SLIP_AT-1]) begin
      slips_r <= burst_slips;
    end
  end

  always_ff @(posedge i_clk) begin
    slips_q[0] <= burst_slips;
    for (int stage = 1; stage <= DATA_AT - SLIP_AT; stage++) begin
      slips_q[stage] <= slips_q[stage-1];
    end
  end

  // symbols and sideband wait in the delay store
  assign store_in.data = in_masked;
  assign store_in.side = i_side;

  bcr_cpe_delay #(
      .WIDTH($bits(store_t)),
      .DELAY(DATA_AT)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (store_in),
      .i_read (stage_valid[DATA_AT-2]),
      .o_data (store_out)
  );

  // derotation by the track
  for (genvar group = 0; group < GROUPS; group++) begin : g_lut
    bcr_nco_lut u_lut_x (
        .i_clk(i_clk),
        .i_idx(index_x[group]),
        .o_cos(cos_x[group]),
        .o_sin(sin_x[group])
    );

    bcr_nco_lut u_lut_y (
        .i_clk(i_clk),
        .i_idx(index_y[group]),
        .o_cos(cos_y[group]),
        .o_sin(sin_y[group])
    );
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rot
    bcr_nco_rot u_rot_x (
        .i_clk(i_clk),
        .i_sym(store_out.data.x[lane]),
        .i_cos(cos_x[lane/GROUP]),
        .i_sin(sin_x[lane/GROUP]),
        .o_sym(o_data.x[lane])
    );

    bcr_nco_rot u_rot_y (
        .i_clk(i_clk),
        .i_sym(store_out.data.y[lane]),
        .i_cos(cos_y[lane/GROUP]),
        .i_sin(sin_y[lane/GROUP]),
        .o_sym(o_data.y[lane])
    );
  end

  // sideband with the slip count on the last beat
  always_ff @(posedge i_clk) begin
    side_r     <= store_out.side;
    side_out_r <= side_r;
    if (side_r.side.last) begin
      side_out_r.rec.slips <= slips_q[DATA_AT-SLIP_AT];
    end
  end

  assign o_valid          = stage_valid[LAT-1];
  assign o_side           = side_out_r;
  assign o_ev_slips_valid = o_valid && o_side.side.last;
  assign o_ev_slips       = o_side.rec.slips;

  // checks
  initial begin
    assert (BACK <= LANES && AHEAD <= LANES && LANES % GROUP == 0)
    else $error("bcr_cpe: the window must reach no further than one beat each way");
    assert (L_MAX - CENTER >= 0 && TRACK_W - LUT_IDX_W >= 1)
    else $error("bcr_cpe: bad window or track widths");
  end

`ifndef SYNTHESIS
  // kept out of synthesis and formal reads, which take no property syntax
  logic [       LAT-1:0] chk_valid_r;
  logic [LANE_CNT_W-1:0] chk_out_count;

  assign chk_out_count = lane_count(o_side.side.last, o_side.side.lanes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= '0;
    end else begin
      chk_valid_r <= {chk_valid_r[LAT-2:0], i_valid};
    end
  end

  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid == chk_valid_r[LAT-1];
  endproperty

  // disable iff reads the reset after the edge that ends a one-cycle reset, so the
  // sampled i_rst_n keeps a beat of the reset cycle out of the antecedent
  property p_next_beat_follows;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid && !i_side.side.last |=> i_valid && !i_side.side.first;
  endproperty

  property p_l_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_side.side.first |-> i_cpe_l >= L_W'(L_MIN) && i_cpe_l <= L_W'(L_MAX);
  endproperty

  a_latency :
  assert property (p_latency);
  a_next_beat_follows :
  assert property (p_next_beat_follows);
  a_l_range :
  assert property (p_l_range);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mask_check
    a_masked_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && lane >= int'(chk_out_count) |-> o_data.x[lane] == '0 && o_data.y[lane] == '0);
  end
`endif

endmodule
