module bcr_ingress
  import bcr_pkg::*;
#(
    parameter int DELAY = DELAY_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic      i_s_tvalid,
    input beat_t     i_s_tdata,
    input tuser_in_t i_s_tuser,
    input logic      i_s_tlast,

    // settings
    input est_cfg_t i_est_cfg,

    // time base
    output logic [TS_W-1:0] o_now,

    // admission
    input  logic [ SLOTS-1:0] i_slot_free,
    output logic              o_alloc_valid,
    output logic [SLOT_W-1:0] o_alloc_slot,

    // window tap
    output logic      o_tap_valid,
    output beat_t     o_tap_data,
    output tap_side_t o_tap_side,

    // descriptors
    output logic  o_desc_valid,
    output desc_t o_desc,

    // delay line output
    output logic  o_dl_valid,
    output beat_t o_dl_data,
    output side_t o_dl_side,

    // events
    output logic o_ev_burst_in,
    output logic o_ev_framing_err,
    output logic o_ev_truncated
);

  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int GAP_W = $clog2(START_SPACING + 1);
  localparam int LINE_DELAY = DELAY - 2;

  if (DELAY < 6) begin : g_bad_delay
    $error("bcr_ingress: DELAY %0d is under 6", DELAY);
  end

  if ((1 << LANE_SHIFT) != LANES) begin : g_bad_lanes
    $error("bcr_ingress: LANES %0d is not a power of two", LANES);
  end

  typedef struct packed {
    side_t side;
    beat_t data;
  } line_word_t;

  // time base
  logic [TS_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  assign o_now = now_r;

  // input register and framing
  logic                       in_valid_r;
  beat_t                      in_data_r;
  tuser_in_t                  in_user_r;
  logic                       in_last_r;
  logic      [LANE_CNT_W-1:0] in_lanes;
  logic                       take_start;
  logic                       take;
  logic                       framing_err;

  bcr_framer #(
      .SPACING(START_SPACING)
  ) u_framer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_s_tvalid   (i_s_tvalid),
      .i_s_tdata    (i_s_tdata),
      .i_s_tuser    (i_s_tuser),
      .i_s_tlast    (i_s_tlast),
      .o_valid      (in_valid_r),
      .o_data       (in_data_r),
      .o_user       (in_user_r),
      .o_last       (in_last_r),
      .o_take_start (take_start),
      .o_take       (take),
      .o_framing_err(framing_err)
  );

  assign in_lanes = lane_count(in_last_r, in_user_r.lanes);

  // settings and time of the registered beat
  est_cfg_t            in_cfg_r;
  logic     [TS_W-1:0] in_time_r;

  always_ff @(posedge i_clk) begin
    if (i_s_tvalid) begin
      in_cfg_r  <= i_est_cfg;
      in_time_r <= now_r;
    end
  end

  // admission
  logic [SLOT_W-1:0] free_slot;

  always_comb begin
    free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (i_slot_free[slot]) begin
        free_slot = SLOT_W'(slot);
      end
    end
  end

  // burst fields, loaded with the first beat
  logic     [     SEQ_W-1:0] seq_r;
  logic     [     SEQ_W-1:0] burst_seq_r;
  logic     [     SRC_W-1:0] burst_src_r;
  est_cfg_t                  burst_cfg_r;
  logic     [      TS_W-1:0] burst_time_r;
  logic                      burst_admit_r;
  logic     [    SLOT_W-1:0] burst_slot_r;
  logic     [WIN_BEAT_W-1:0] burst_win_end_r;
  logic     [WIN_BEAT_W-1:0] start_win_end;

  assign start_win_end = WIN_BEAT_W'((in_cfg_r.n >> LANE_SHIFT) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (take_start) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_start) begin
      burst_seq_r     <= seq_r;
      burst_src_r     <= in_user_r.src;
      burst_cfg_r     <= in_cfg_r;
      burst_time_r    <= in_time_r;
      burst_admit_r   <= |i_slot_free;
      burst_slot_r    <= free_slot;
      burst_win_end_r <= start_win_end;
    end
  end

  // window position of the beat
  logic [WIN_BEAT_W-1:0] win_next_r;
  logic                  win_open_r;
  logic [WIN_BEAT_W-1:0] beat_idx;
  logic                  beat_win;
  logic                  beat_win_end;

  always_comb begin
    if (take_start) begin
      beat_idx     = '0;
      beat_win     = 1'b1;
      beat_win_end = (start_win_end == '0);
    end else begin
      beat_idx     = win_next_r;
      beat_win     = win_open_r;
      beat_win_end = win_open_r && (win_next_r == burst_win_end_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_open_r <= 1'b0;
    end else if (take) begin
      win_open_r <= beat_win && !beat_win_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      win_next_r <= beat_idx + 1'b1;
    end
  end

  // look-ahead stage
  logic                   hold_valid_r;
  beat_t                  hold_data_r;
  logic                   hold_first_r;
  logic                   hold_tlast_r;
  logic  [LANE_CNT_W-1:0] hold_lanes_r;
  logic                   hold_win_r;
  logic                   hold_win_end_r;
  logic  [WIN_BEAT_W-1:0] hold_idx_r;
  logic                   framing_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r  <= 1'b0;
      framing_err_r <= 1'b0;
    end else begin
      hold_valid_r  <= take;
      framing_err_r <= framing_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      hold_data_r    <= in_data_r;
      hold_first_r   <= take_start;
      hold_tlast_r   <= in_last_r;
      hold_lanes_r   <= in_lanes;
      hold_win_r     <= beat_win;
      hold_win_end_r <= beat_win_end;
      hold_idx_r     <= beat_idx;
    end
  end

  // The held beat is the last of its burst on tlast, and also when the beat
  // behind it is idle or carries any start, accepted or not.
  logic  hold_end;
  logic  hold_trunc;
  side_t hold_side;

  assign hold_end   = hold_tlast_r || !in_valid_r || in_user_r.start;
  assign hold_trunc = !hold_tlast_r && hold_end;

  always_comb begin
    hold_side.first = hold_first_r;
    hold_side.last  = hold_end;
    hold_side.lanes = hold_lanes_r;
    hold_side.src   = burst_src_r;
    hold_side.seq   = burst_seq_r;
    hold_side.trunc = hold_trunc;
  end

  // window tap
  assign o_tap_valid = hold_valid_r && burst_admit_r && hold_win_r;
  assign o_tap_data  = hold_data_r;

  always_comb begin
    o_tap_side.first   = hold_first_r;
    o_tap_side.last    = hold_win_end_r || hold_end;
    o_tap_side.lanes   = hold_lanes_r;
    o_tap_side.slot    = burst_slot_r;
    o_tap_side.seq     = burst_seq_r;
    o_tap_side.cfg     = burst_cfg_r;
    o_tap_side.t_first = burst_time_r;
  end

  assign o_alloc_valid = hold_valid_r && hold_first_r && burst_admit_r;
  assign o_alloc_slot  = burst_slot_r;

  // descriptor
  assign o_desc_valid  = hold_valid_r && hold_win_r && (hold_win_end_r || hold_end);

  always_comb begin
    o_desc.admitted = burst_admit_r;
    o_desc.cfg      = burst_cfg_r;
    o_desc.n_eff    = (N_W'(hold_idx_r) << LANE_SHIFT) + N_W'(hold_lanes_r);
    o_desc.src      = burst_src_r;
    o_desc.seq      = burst_seq_r;
  end

  // events
  assign o_ev_burst_in    = hold_valid_r && hold_first_r;
  assign o_ev_framing_err = framing_err_r;
  assign o_ev_truncated   = hold_valid_r && hold_trunc;

  // delay line
  line_word_t line_in;
  line_word_t line_out;

  assign line_in.side = hold_side;
  assign line_in.data = hold_data_r;

  bcr_delay_line #(
      .WIDTH($bits(line_word_t)),
      .DELAY(LINE_DELAY)
  ) u_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hold_valid_r),
      .i_data (line_in),
      .o_valid(o_dl_valid),
      .o_data (line_out)
  );

  assign o_dl_side = line_out.side;
  assign o_dl_data = line_out.data;

  // checks
  // Synthesis leaves out the check state below. Proof readers define
  // SYNTHESIS as well, so FORMAL keeps the section for them.
`ifndef SYNTHESIS
  `define BCR_INGRESS_CHECKS
`elsif FORMAL
  `define BCR_INGRESS_CHECKS
`endif

`ifdef BCR_INGRESS_CHECKS
  // check state
  localparam int COUNT_W = 16;
  localparam int SHADOW_W = $clog2(LINE_DELAY + 1);
  localparam int SHADOW_DEPTH = 1 << SHADOW_W;

  typedef struct packed {
    logic [COUNT_W-1:0] stamp;
    side_t              side;
    beat_t              data;
  } shadow_t;

  // Beats entering the delay line are copied into a shadow queue with their
  // cycle, and each beat leaving the line must match the head of the queue.
  logic    [ COUNT_W-1:0] check_time_r;
  shadow_t                shadow_r        [SHADOW_DEPTH];
  logic    [SHADOW_W-1:0] shadow_wr_r;
  logic    [SHADOW_W-1:0] shadow_rd_r;
  shadow_t                shadow_head;
  logic    [SHADOW_W-1:0] shadow_count;
  logic                   head_due;
  logic                   out_open_r;
  logic    [   SEQ_W-1:0] out_seq_r;
  logic    [   SEQ_W-1:0] out_burst_seq_r;
  logic    [   SRC_W-1:0] out_burst_src_r;
  logic    [   GAP_W-1:0] out_gap_r;
  logic                   desc_owed;
  logic                   desc_owed_r;
  logic    [   SEQ_W-1:0] desc_seq_r;
  logic                   tap_open_r;
  logic    [   SEQ_W-1:0] tap_seq_r;
  logic    [  SLOT_W-1:0] tap_slot_r;
  logic    [   SLOTS-1:0] slot_free_r;
  logic                   out_first;
  logic                   tap_first;

  assign shadow_head = shadow_r[shadow_rd_r];
  assign shadow_count = shadow_wr_r - shadow_rd_r;
  assign head_due     = (shadow_count != '0)
                     && (shadow_head.stamp == check_time_r - COUNT_W'(LINE_DELAY));
  assign desc_owed = desc_owed_r || (hold_valid_r && hold_first_r);
  assign out_first = o_dl_valid && o_dl_side.first;
  assign tap_first = o_tap_valid && o_tap_side.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_time_r <= '0;
      shadow_wr_r  <= '0;
      shadow_rd_r  <= '0;
      out_open_r   <= 1'b0;
      out_seq_r    <= '0;
      out_gap_r    <= GAP_W'(START_SPACING);
      desc_owed_r  <= 1'b0;
      desc_seq_r   <= '0;
      tap_open_r   <= 1'b0;
    end else begin
      check_time_r <= check_time_r + 1'b1;
      if (hold_valid_r) begin
        shadow_wr_r <= shadow_wr_r + 1'b1;
      end
      if (o_dl_valid || head_due) begin
        shadow_rd_r <= shadow_rd_r + 1'b1;
      end
      if (o_dl_valid) begin
        out_open_r <= !o_dl_side.last;
      end
      if (out_first) begin
        out_seq_r <= o_dl_side.seq + 1'b1;
        out_gap_r <= GAP_W'(1);
      end else if (out_gap_r != GAP_W'(START_SPACING)) begin
        out_gap_r <= out_gap_r + 1'b1;
      end
      desc_owed_r <= desc_owed && !o_desc_valid;
      if (o_desc_valid) begin
        desc_seq_r <= desc_seq_r + 1'b1;
      end
      if (o_tap_valid) begin
        tap_open_r <= !o_tap_side.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_valid_r) begin
      shadow_r[shadow_wr_r].stamp <= check_time_r;
      shadow_r[shadow_wr_r].side  <= hold_side;
      shadow_r[shadow_wr_r].data  <= hold_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_free_r <= i_slot_free;
    if (out_first) begin
      out_burst_seq_r <= o_dl_side.seq;
      out_burst_src_r <= o_dl_side.src;
    end
    if (tap_first) begin
      tap_seq_r  <= o_tap_side.seq;
      tap_slot_r <= o_tap_side.slot;
    end
  end

`ifdef FORMAL
  a_cfg_legal :
  assert property (@(posedge i_clk) !i_rst_n || !take_start
                   || (((in_cfg_r.n & N_W'(N_STEP - 1)) == '0) && (in_cfg_r.n >= N_W'(LANES))
                       && (in_cfg_r.n <= N_W'(N_MAX))));
  a_line_extra :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid || head_due);
  a_line_loss :
  assert property (@(posedge i_clk) !i_rst_n || !head_due || o_dl_valid);
  a_line_tag :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid
                   || ({o_dl_side, o_dl_data} == {shadow_head.side, shadow_head.data}));
  a_line_depth :
  assert property (@(posedge i_clk) !i_rst_n || (shadow_count <= SHADOW_W'(LINE_DELAY)));
  a_line_framing :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid || (o_dl_side.first == !out_open_r));
  a_line_seq :
  assert property (@(posedge i_clk) !i_rst_n || !out_first || (o_dl_side.seq == out_seq_r));
  a_line_burst :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid || o_dl_side.first
                   || ({o_dl_side.seq, o_dl_side.src} == {out_burst_seq_r, out_burst_src_r}));
  a_line_spacing :
  assert property (@(posedge i_clk) !i_rst_n || !out_first || (out_gap_r == GAP_W'(START_SPACING)));
  a_line_lanes :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid
                   || ((o_dl_side.lanes != '0) && (o_dl_side.lanes <= LANE_CNT_W'(LANES))
                       && (o_dl_side.last || (o_dl_side.lanes == LANE_CNT_W'(LANES)))
                       && (!o_dl_side.trunc || o_dl_side.last)));
  a_desc_order :
  assert property (@(posedge i_clk) !i_rst_n || !o_desc_valid
                   || (desc_owed && (o_desc.seq == desc_seq_r)));
  a_desc_single :
  assert property (@(posedge i_clk) !i_rst_n || !(hold_valid_r && hold_first_r) || !desc_owed_r);
  a_desc_by_last :
  assert property (@(posedge i_clk) !i_rst_n || !(hold_valid_r && hold_end && desc_owed)
                   || o_desc_valid);
  a_desc_size :
  assert property (@(posedge i_clk) !i_rst_n || !o_desc_valid
                   || ((o_desc.n_eff != '0) && (o_desc.n_eff <= o_desc.cfg.n)));
  a_alloc_tap :
  assert property (@(posedge i_clk) !i_rst_n || (o_alloc_valid == tap_first));
  a_alloc_free :
  assert property (@(posedge i_clk) !i_rst_n || !o_alloc_valid
                   || (o_ev_burst_in && slot_free_r[o_alloc_slot]));
  a_tap_owned :
  assert property (@(posedge i_clk) !i_rst_n || !o_tap_valid || (o_tap_side.first == !tap_open_r));
  a_tap_burst :
  assert property (@(posedge i_clk) !i_rst_n || !o_tap_valid || o_tap_side.first
                   || ({o_tap_side.seq, o_tap_side.slot} == {tap_seq_r, tap_slot_r}));
  a_tap_desc :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((o_tap_valid && o_tap_side.last) == (o_desc_valid && o_desc.admitted)));
`else
  property p_cfg_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    take_start |-> ((in_cfg_r.n & N_W'(N_STEP - 1)) == '0) && (in_cfg_r.n >= N_W'(LANES))
                   && (in_cfg_r.n <= N_W'(N_MAX));
  endproperty

  property p_line_extra;
    @(posedge i_clk) disable iff (!i_rst_n) o_dl_valid |-> head_due;
  endproperty

  property p_line_loss;
    @(posedge i_clk) disable iff (!i_rst_n) head_due |-> o_dl_valid;
  endproperty

  property p_line_tag;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_dl_valid |-> ({o_dl_side, o_dl_data} == {shadow_head.side, shadow_head.data});
  endproperty

  property p_line_depth;
    @(posedge i_clk) disable iff (!i_rst_n) shadow_count <= SHADOW_W'(LINE_DELAY);
  endproperty

  property p_line_framing;
    @(posedge i_clk) disable iff (!i_rst_n) o_dl_valid |-> (o_dl_side.first == !out_open_r);
  endproperty

  property p_line_seq;
    @(posedge i_clk) disable iff (!i_rst_n) out_first |-> (o_dl_side.seq == out_seq_r);
  endproperty

  property p_line_burst;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_dl_valid && !o_dl_side.first)
    |-> ({o_dl_side.seq, o_dl_side.src} == {out_burst_seq_r, out_burst_src_r});
  endproperty

  property p_line_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) out_first |-> (out_gap_r == GAP_W'(START_SPACING));
  endproperty

  property p_line_lanes;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_dl_valid |-> (o_dl_side.lanes != '0) && (o_dl_side.lanes <= LANE_CNT_W'(LANES))
                   && (o_dl_side.last || (o_dl_side.lanes == LANE_CNT_W'(LANES)))
                   && (!o_dl_side.trunc || o_dl_side.last);
  endproperty

  property p_desc_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid |-> desc_owed && (o_desc.seq == desc_seq_r);
  endproperty

  property p_desc_single;
    @(posedge i_clk) disable iff (!i_rst_n) (hold_valid_r && hold_first_r) |-> !desc_owed_r;
  endproperty

  property p_desc_by_last;
    @(posedge i_clk) disable iff (!i_rst_n) (hold_valid_r && hold_end && desc_owed) |-> o_desc_valid;
  endproperty

  property p_desc_size;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid |-> (o_desc.n_eff != '0) && (o_desc.n_eff <= o_desc.cfg.n);
  endproperty

  property p_alloc_tap;
    @(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid == tap_first;
  endproperty

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> o_ev_burst_in && slot_free_r[o_alloc_slot];
  endproperty

  property p_tap_owned;
    @(posedge i_clk) disable iff (!i_rst_n) o_tap_valid |-> (o_tap_side.first == !tap_open_r);
  endproperty

  property p_tap_burst;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tap_valid && !o_tap_side.first)
    |-> ({o_tap_side.seq, o_tap_side.slot} == {tap_seq_r, tap_slot_r});
  endproperty

  property p_tap_desc;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tap_valid && o_tap_side.last) == (o_desc_valid && o_desc.admitted);
  endproperty

  a_cfg_legal :
  assert property (p_cfg_legal);
  a_line_extra :
  assert property (p_line_extra);
  a_line_loss :
  assert property (p_line_loss);
  a_line_tag :
  assert property (p_line_tag);
  a_line_depth :
  assert property (p_line_depth);
  a_line_framing :
  assert property (p_line_framing);
  a_line_seq :
  assert property (p_line_seq);
  a_line_burst :
  assert property (p_line_burst);
  a_line_spacing :
  assert property (p_line_spacing);
  a_line_lanes :
  assert property (p_line_lanes);
  a_desc_order :
  assert property (p_desc_order);
  a_desc_single :
  assert property (p_desc_single);
  a_desc_by_last :
  assert property (p_desc_by_last);
  a_desc_size :
  assert property (p_desc_size);
  a_alloc_tap :
  assert property (p_alloc_tap);
  a_alloc_free :
  assert property (p_alloc_free);
  a_tap_owned :
  assert property (p_tap_owned);
  a_tap_burst :
  assert property (p_tap_burst);
  a_tap_desc :
  assert property (p_tap_desc);
`endif
`endif
  `undef BCR_INGRESS_CHECKS

endmodule
