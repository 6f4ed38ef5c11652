module bcr_eq_fir_sva
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
  import bcr_eq_fir_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_dl_valid,
    input beat_t                 i_dl_data,
    input eq_side_t              i_dl_side,
    input logic                  i_set_valid,
    input tap_set_t              i_set,
    input eq_record_t            i_set_rec,
    input logic                  o_m_tvalid,
    input logic [    BEAT_W-1:0] o_m_tdata,
    input logic [TUSER_IN_W-1:0] o_m_tuser,
    input logic                  o_m_tlast,
    input logic                  o_rec_valid,
    input eq_record_t            o_rec,

    // taps and window of the beat in the lane inputs, and its lane count
    input logic                   s1_valid,
    input tap_set_t [COPIES-1:0]  s1_taps,
    input sym_t                   s1_window[TRIBS][WIN],
    input logic                   s2_valid,
    input logic  [LANE_CNT_W-1:0] s2_count
);

  typedef sym_t [TRIBS-1:0][LANES-1:0] tribs_t;
  typedef sym_t [TRIBS-1:0][WIN-1:0] window_t;

  // lanes in use, the lanes field counts only on a tlast beat
  function automatic logic [LANE_CNT_W-1:0] used_lanes(input eq_side_t side);
    if (side.trunc || !side.last || (side.lanes == '0) || (side.lanes > LANE_CNT_W'(LANES))) begin
      return LANE_CNT_W'(LANES);
    end
    return side.lanes;
  endfunction

  function automatic tribs_t masked(input beat_t data, input eq_side_t side);
    tribs_t tribs;
    for (int lane = 0; lane < LANES; lane++) begin
      tribs[0][lane] = data.x[lane].i;
      tribs[1][lane] = data.x[lane].q;
      tribs[2][lane] = data.y[lane].i;
      tribs[3][lane] = data.y[lane].q;
      if (lane >= int'(used_lanes(side))) begin
        for (int trib = 0; trib < TRIBS; trib++) begin
          tribs[trib][lane] = '0;
        end
      end
    end
    return tribs;
  endfunction

  // set waiting for its burst, and the set of the open burst
  tap_set_t   next_set_r;
  eq_record_t next_rec_r;
  tap_set_t   burst_set_r;
  eq_record_t burst_rec_r;
  tap_set_t   beat_set;
  eq_record_t beat_rec;
  logic       in_first;

  assign in_first = i_dl_valid && i_dl_side.first;
  assign beat_set = in_first ? next_set_r : burst_set_r;
  assign beat_rec = in_first ? next_rec_r : burst_rec_r;

  always_ff @(posedge i_clk) begin
    if (i_set_valid) begin
      next_set_r <= i_set;
      next_rec_r <= i_set_rec;
    end
    if (in_first) begin
      burst_set_r <= next_set_r;
      burst_rec_r <= next_rec_r;
    end
  end

  // beat at the input, one cycle on
  logic       valid0_r;
  eq_side_t   side0_r;
  tribs_t     data0_r;
  tap_set_t   set0_r;
  eq_record_t rec0_r;
  logic       valid0b_r;
  eq_side_t   side0b_r;
  tribs_t     data0b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid0_r  <= 1'b0;
      valid0b_r <= 1'b0;
    end else begin
      valid0_r  <= i_dl_valid;
      valid0b_r <= valid0_r;
    end
    side0_r  <= i_dl_side;
    data0_r  <= masked(i_dl_data, i_dl_side);
    set0_r   <= beat_set;
    rec0_r   <= beat_rec;
    side0b_r <= side0_r;
    data0b_r <= data0_r;
  end

  // window, zero before the first and past the last symbol of the burst
  window_t window;
  tribs_t  next_data;
  logic    has_prev;

  assign next_data = masked(i_dl_data, i_dl_side);
  assign has_prev  = !side0_r.first && valid0b_r && !side0b_r.last;

  always_comb begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int pos = 0; pos < WIN; pos++) begin
        if (pos < HALF) begin
          window[trib][pos] = has_prev ? data0b_r[trib][LANES-HALF+pos] : '0;
        end else if (pos < HALF + LANES) begin
          window[trib][pos] = data0_r[trib][pos-HALF];
        end else begin
          window[trib][pos] = side0_r.last ? '0 : next_data[trib][pos-HALF-LANES];
        end
      end
    end
  end

  // stages 1 to 3
  logic       valid1_r;
  eq_side_t   side1_r;
  tap_set_t   set1_r;
  eq_record_t rec1_r;
  window_t    window1_r;
  logic       valid2_r;
  eq_side_t   side2_r;
  eq_record_t rec2_r;
  logic       valid3_r;
  eq_side_t   side3_r;
  eq_record_t rec3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
    end else begin
      valid1_r <= valid0_r;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
    end
    side1_r   <= side0_r;
    set1_r    <= set0_r;
    rec1_r    <= rec0_r;
    window1_r <= window;
    side2_r   <= side1_r;
    rec2_r    <= rec1_r;
    side3_r   <= side2_r;
    rec3_r    <= rec2_r;
  end

  // lane inputs
  logic taps_match;
  logic window_match;

  always_comb begin
    taps_match = 1'b1;
    for (int copy = 0; copy < COPIES; copy++) begin
      taps_match &= s1_taps[copy] == set1_r;
    end
    window_match = 1'b1;
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int pos = 0; pos < WIN; pos++) begin
        window_match &= s1_window[trib][pos] == window1_r[trib][pos];
      end
    end
  end

  // output beat
  tuser_in_t out_user;
  beat_t     out_data;
  logic      out_zero;

  assign out_user = tuser_in_t'(o_m_tuser);
  assign out_data = beat_t'(o_m_tdata);

  always_comb begin
    out_zero = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= int'(used_lanes(side3_r))) begin
        out_zero &= (out_data.x[lane] == '0) && (out_data.y[lane] == '0);
      end
    end
  end

  // every beat of a burst is filtered with the set loaded for that burst
  a_taps_of_burst :
  assert property (@(posedge i_clk) !i_rst_n || (s1_valid == valid1_r)
                   && (!s1_valid || taps_match));

  // symbols outside the burst and past a partial last beat enter as zero
  a_window :
  assert property (@(posedge i_clk) !i_rst_n || !s1_valid || window_match);

  a_lane_count :
  assert property (@(posedge i_clk) !i_rst_n || (s2_valid == valid2_r)
                   && (!s2_valid || (s2_count == used_lanes(side2_r))));

  a_out_lanes_zero :
  assert property (@(posedge i_clk) !i_rst_n || !o_m_tvalid || out_zero);

  // output sideband and the record of the burst's own set
  a_out_side :
  assert property (@(posedge i_clk) !i_rst_n || (o_m_tvalid == valid3_r)
                   && (!o_m_tvalid || ((out_user.start == side3_r.first)
                       && (out_user.src == side3_r.src) && (o_m_tlast == side3_r.last)
                       && (out_user.lanes == (side3_r.last ? used_lanes(side3_r) : '0)))));

  a_out_rec :
  assert property (@(posedge i_clk) !i_rst_n || (o_rec_valid == (valid3_r && side3_r.first))
                   && (!o_rec_valid || (o_rec == rec3_r)));

endmodule
