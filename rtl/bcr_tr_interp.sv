module bcr_tr_interp
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
  import bcr_tr_coef_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // delayed stream
    input logic                         i_dl_valid,
    input tr_beat_t                     i_dl_beat,
    input logic     [TR_BEAT_IDX_W-1:0] i_dl_idx,

    // descriptor and phase queues, first word fall through
    input  logic      i_desc_valid,
    input  tr_desc_t  i_desc,
    output logic      o_desc_pop,
    input  logic      i_phase_valid,
    input  tr_phase_t i_phase,
    output logic      o_phase_pop,

    // interpolated beats, TR_INTERP_PIPE cycles after their last input beat
    output logic     o_valid,
    output beat_t    o_beat,
    output tr_side_t o_side
);

  localparam int PARTS = 4;
  localparam int BEATS_W = TR_LEN_W - TR_LANE_SHIFT + 1;

  // the shifter takes the high shift bits in its first level and the low ones in its second
  localparam int FINE_W = TR_SHIFT_W / 2;
  localparam int FINE_N = 1 << FINE_W;
  localparam int COARSE_N = (TR_SHIFT_MAX >> FINE_W) + 1;
  localparam int LEVEL1 = TR_SPAN + FINE_N - 1;

  // cycles of the shifter, the scaled taps and the lanes
  localparam int SHIFT_PIPE = 2;
  localparam int LANE_PIPE = 3;
  localparam int OUT_DELAY = TR_INTERP_PIPE - SHIFT_PIPE - LANE_PIPE;

  // one copy of the scaled taps for each group of lanes
  localparam int COPY_LANES = 8;
  localparam int COPIES = ceil_div(LANES, COPY_LANES);

  // The table peaks at 1.0 (phase 0, tap 3), so a scaled tap needs fewer bits than the package
  // allows, and every lane multiplier is that much narrower.
  function automatic int coef_peak();
    int peak;
    peak = 0;
    for (int phase = 0; phase < TR_PH; phase++) begin
      for (int tap = 0; tap < TR_TAPS; tap++) begin
        int value;
        value = int'($signed(TR_COEF[phase][tap]));
        peak  = (value > peak) ? value : ((-value > peak) ? -value : peak);
      end
    end
    return peak;
  endfunction

  localparam longint CG_PEAK = (longint'(coef_peak()) * ((longint'(1) << TR_G_W) - 1)
      + (longint'(1) << (TR_G_FRAC - 1))) >>> TR_G_FRAC;
  localparam int CG_W = $clog2(CG_PEAK + 1) + 1;

  if (OUT_DELAY < 1) begin : g_bad_pipe
    $error("TR_INTERP_PIPE is shorter than the interpolator's pipeline");
  end

  if (CG_W > TR_CG_W) begin : g_bad_cg
    $error("scaled taps wider than TR_CG_W");
  end

  typedef struct packed {
    cplx_t y;
    cplx_t x;
  } pair_t;

  // beats g - 2 and g - 1 before the current beat g
  tr_beat_t                     prev1_r;
  tr_beat_t                     prev2_r;
  logic                         prev1_valid_r;
  logic                         prev2_valid_r;
  logic     [TR_BEAT_IDX_W-1:0] prev1_idx_r;
  logic     [TR_BEAT_IDX_W-1:0] prev2_idx_r;

  always_ff @(posedge i_clk) begin
    prev1_r     <= i_dl_beat;
    prev2_r     <= prev1_r;
    prev1_idx_r <= i_dl_idx;
    prev2_idx_r <= prev1_idx_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev1_valid_r <= 1'b0;
      prev2_valid_r <= 1'b0;
    end else begin
      prev1_valid_r <= i_dl_valid;
      prev2_valid_r <= prev1_valid_r;
    end
  end

  // burst control
  logic                     busy_r;
  logic [      BEATS_W-1:0] left_r;
  logic                     start;
  logic                     active;
  logic                     last;
  logic [      BEATS_W-1:0] beats;
  logic [TR_LANE_SHIFT-1:0] tail;
  logic [   LANE_CNT_W-1:0] tail_lanes;

  assign start = i_rst_n && !busy_r && i_dl_valid && i_desc_valid && (i_dl_idx == i_desc.first_out);
  assign active = start || (i_rst_n && busy_r);
  assign beats = BEATS_W'(({1'b0, i_desc.len} + (TR_LEN_W + 1)'(LANES - 1)) >> TR_LANE_SHIFT);
  assign last = busy_r ? (left_r == BEATS_W'(1)) : (beats == BEATS_W'(1));
  assign tail = i_desc.len[TR_LANE_SHIFT-1:0];
  assign tail_lanes = (tail == '0) ? LANE_CNT_W'(LANES) : LANE_CNT_W'(tail);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      left_r <= '0;
    end else if (active) begin
      busy_r <= !last;
      left_r <= (busy_r ? left_r : beats) - BEATS_W'(1);
    end
  end

  assign o_phase_pop = active;
  assign o_desc_pop  = active && last;

  // side information of the beat
  tr_side_t side;

  always_comb begin
    side       = '0;
    side.first = !busy_r;
    side.last  = last;
    side.lanes = last ? tail_lanes : LANE_CNT_W'(LANES);
    side.src   = i_desc.rec.src;
    if (!busy_r) begin
      side.srec = i_desc.rec;
    end
    if (last) begin
      side.erec.seq   = i_desc.rec.seq;
      side.erec.src   = i_desc.rec.src;
      side.erec.drift = i_phase.drift;
      side.erec.limit = i_phase.limit;
    end
  end

  logic     [TR_INTERP_PIPE-1:0] valid_r;
  tr_side_t                      side_r  [TR_INTERP_PIPE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[TR_INTERP_PIPE-2:0], active};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= side;
    for (int stage = 1; stage < TR_INTERP_PIPE; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  // three-beat window
  pair_t window[TR_WINDOW];

  always_comb begin
    for (int pos = 0; pos < TR_SPB; pos++) begin
      window[pos].x          = prev2_r.x[pos];
      window[pos].y          = prev2_r.y[pos];
      window[TR_SPB+pos].x   = prev1_r.x[pos];
      window[TR_SPB+pos].y   = prev1_r.y[pos];
      window[2*TR_SPB+pos].x = i_dl_beat.x[pos];
      window[2*TR_SPB+pos].y = i_dl_beat.y[pos];
    end
  end

  // shifter, first level by the high shift bits
  logic  [COARSE_N-1:0] coarse_hot;
  pair_t                level1     [LEVEL1];
  pair_t                level1_r   [LEVEL1];
  logic  [  FINE_W-1:0] fine_r;

  always_comb begin
    for (int step = 0; step < COARSE_N; step++) begin
      coarse_hot[step] = (i_phase.shift >> FINE_W) == TR_SHIFT_W'(step);
    end
  end

  always_comb begin
    for (int pos = 0; pos < LEVEL1; pos++) begin
      level1[pos] = '0;
      for (int step = 0; step < COARSE_N; step++) begin
        if (step * FINE_N + pos < TR_WINDOW) begin
          level1[pos] |= coarse_hot[step] ? window[step*FINE_N+pos] : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    level1_r <= level1;
    fine_r   <= i_phase.shift[FINE_W-1:0];
  end

  // second level by the low shift bits
  pair_t level2  [TR_SPAN];
  pair_t level2_r[TR_SPAN];

  always_comb begin
    for (int pos = 0; pos < TR_SPAN; pos++) begin
      level2[pos] = '0;
      for (int step = 0; step < FINE_N; step++) begin
        level2[pos] |= (fine_r == FINE_W'(step)) ? level1_r[step+pos] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    level2_r <= level2;
  end

  // taps scaled by the burst's gain, in step with the shifter
  logic signed [CG_W-1:0] cg[COPIES][TR_TAPS];

  bcr_tr_interp_coef #(
      .CG_W  (CG_W),
      .COPIES(COPIES)
  ) u_coef (
      .i_clk  (i_clk),
      .i_phase(i_phase.phase),
      .i_gain (i_desc.rec.gain),
      .o_cg   (cg)
  );

  // lanes
  sym_t [LANES-1:0][PARTS-1:0] lane_y;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sym_t lane_sym[PARTS][TR_TAPS];

    always_comb begin
      for (int tap = 0; tap < TR_TAPS; tap++) begin
        lane_sym[0][tap] = level2_r[2*lane+tap].x.i;
        lane_sym[1][tap] = level2_r[2*lane+tap].x.q;
        lane_sym[2][tap] = level2_r[2*lane+tap].y.i;
        lane_sym[3][tap] = level2_r[2*lane+tap].y.q;
      end
    end

    bcr_tr_interp_lane #(
        .CG_W (CG_W),
        .PARTS(PARTS)
    ) u_lane (
        .i_clk(i_clk),
        .i_sym(lane_sym),
        .i_cg (cg[lane/COPY_LANES]),
        .o_y  (lane_y[lane])
    );
  end

  // output delay to the pipeline budget
  beat_t lane_beat;
  beat_t out_r[OUT_DELAY];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_beat.x[lane].i = lane_y[lane][0];
      lane_beat.x[lane].q = lane_y[lane][1];
      lane_beat.y[lane].i = lane_y[lane][2];
      lane_beat.y[lane].q = lane_y[lane][3];
    end
  end

  always_ff @(posedge i_clk) begin
    out_r[0] <= lane_beat;
    for (int stage = 1; stage < OUT_DELAY; stage++) begin
      out_r[stage] <= out_r[stage-1];
    end
  end

  assign o_valid = valid_r[TR_INTERP_PIPE-1] && i_rst_n;
  assign o_beat  = o_valid ? out_r[OUT_DELAY-1] : '0;
  assign o_side  = o_valid ? side_r[TR_INTERP_PIPE-1] : '0;

  // checks
  property p_phase_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_phase_pop |-> i_phase_valid;
  endproperty

  property p_phase_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_phase_pop |-> (i_phase.last == last);
  endproperty

  property p_shift_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_phase_pop |-> (i_phase.shift <= TR_SHIFT_W'(TR_SHIFT_MAX));
  endproperty

  property p_desc_held;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> i_desc_valid;
  endproperty

  property p_desc_len;
    @(posedge i_clk) disable iff (!i_rst_n) start |-> (i_desc.len != '0);
  endproperty

  property p_window_filled;
    @(posedge i_clk) disable iff (!i_rst_n)
    start |-> prev1_valid_r && prev2_valid_r
        && (prev1_idx_r == i_dl_idx - TR_BEAT_IDX_W'(1)) && (prev2_idx_r == i_dl_idx - TR_BEAT_IDX_W'(2));
  endproperty

  property p_stream_steady;
    @(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> i_dl_valid && (i_dl_idx == prev1_idx_r + TR_BEAT_IDX_W'(1));
  endproperty

  // a head descriptor whose first beat has gone by would never start
  logic [TR_BEAT_IDX_W-1:0] desc_lead;

  assign desc_lead = i_desc.first_out - i_dl_idx;

  property p_desc_ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_desc_valid && i_dl_valid && !busy_r) |-> !desc_lead[TR_BEAT_IDX_W-1];
  endproperty

  property p_out_unbroken;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !o_side.first) |-> $past(
        o_valid && !o_side.last
    );
  endproperty

  a_phase_ready :
  assert property (p_phase_ready);
  a_phase_last :
  assert property (p_phase_last);
  a_shift_range :
  assert property (p_shift_range);
  a_desc_held :
  assert property (p_desc_held);
  a_desc_len :
  assert property (p_desc_len);
  a_window_filled :
  assert property (p_window_filled);
  a_stream_steady :
  assert property (p_stream_steady);
  a_desc_ahead :
  assert property (p_desc_ahead);
  a_out_unbroken :
  assert property (p_out_unbroken);

endmodule
