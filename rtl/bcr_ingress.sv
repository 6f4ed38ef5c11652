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

  if ((1 << LANE_SHIFT) != LANES) begin : g_bad_lanes
    $error("bcr_ingress: LANES %0d is not a power of two", LANES);
  end

  // framing, burst fields, window position, look-ahead stage and delay line
  logic                   take_start;
  logic  [WIN_BEAT_W-1:0] start_win_end;
  logic  [    SLOT_W-1:0] free_slot;
  logic                   admit;
  logic                   in_valid;
  logic  [LANE_CNT_W-1:0] in_lanes;
  logic  [     SEQ_W-1:0] burst_seq;
  logic  [     SRC_W-1:0] burst_src;
  logic  [      TS_W-1:0] burst_time;
  logic                   burst_admit;
  logic  [    SLOT_W-1:0] burst_slot;
  logic                   hold_valid;
  beat_t                  hold_data;
  logic                   hold_first;
  logic                   hold_tlast;
  logic  [LANE_CNT_W-1:0] hold_lanes;
  logic                   hold_win;
  logic                   hold_win_end;
  logic  [WIN_BEAT_W-1:0] hold_idx;
  logic                   hold_end;
  side_t                  hold_side;

  bcr_burst_front #(
      .DELAY     (DELAY),
      .TIME_W    (TS_W),
      .SEQUENCE_W(SEQ_W),
      .SLOT_COUNT(SLOTS),
      .HEAD_W    (WIN_BEAT_W),
      .SIDE_W    ($bits(side_t))
  ) u_front (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (i_s_tvalid),
      .i_s_tdata       (i_s_tdata),
      .i_s_tuser       (i_s_tuser),
      .i_s_tlast       (i_s_tlast),
      .o_now           (o_now),
      .o_in_valid      (in_valid),
      .o_in_lanes      (in_lanes),
      .o_take_start    (take_start),
      .i_head_end      (start_win_end),
      .i_slot_free     (i_slot_free),
      .o_admit         (admit),
      .o_free_slot     (free_slot),
      .o_burst_seq     (burst_seq),
      .o_burst_src     (burst_src),
      .o_burst_time    (burst_time),
      .o_burst_admit   (burst_admit),
      .o_burst_slot    (burst_slot),
      .o_hold_valid    (hold_valid),
      .o_hold_data     (hold_data),
      .o_hold_first    (hold_first),
      .o_hold_tlast    (hold_tlast),
      .o_hold_lanes    (hold_lanes),
      .o_hold_head     (hold_win),
      .o_hold_head_end (hold_win_end),
      .o_hold_idx      (hold_idx),
      .o_hold_end      (hold_end),
      .o_hold_side     (hold_side),
      .o_dl_valid      (o_dl_valid),
      .o_dl_data       (o_dl_data),
      .o_dl_side       (o_dl_side),
      .o_ev_burst_in   (o_ev_burst_in),
      .o_ev_framing_err(o_ev_framing_err),
      .o_ev_truncated  (o_ev_truncated)
  );

  // settings of the registered beat, and of its burst
  est_cfg_t in_cfg_r;
  est_cfg_t burst_cfg_r;

  always_ff @(posedge i_clk) begin
    if (i_s_tvalid) begin
      in_cfg_r <= i_est_cfg;
    end
  end

  assign start_win_end = WIN_BEAT_W'((in_cfg_r.n >> LANE_SHIFT) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (take_start) begin
      burst_cfg_r <= in_cfg_r;
    end
  end

  // window tap
  assign o_tap_valid = hold_valid && burst_admit && hold_win;
  assign o_tap_data  = hold_data;

  always_comb begin
    o_tap_side.first   = hold_first;
    o_tap_side.last    = hold_win_end || hold_end;
    o_tap_side.lanes   = hold_lanes;
    o_tap_side.slot    = burst_slot;
    o_tap_side.seq     = burst_seq;
    o_tap_side.cfg     = burst_cfg_r;
    o_tap_side.t_first = burst_time;
  end

  assign o_alloc_valid = hold_valid && hold_first && burst_admit;
  assign o_alloc_slot  = burst_slot;

  // descriptor
  assign o_desc_valid  = hold_valid && hold_win && (hold_win_end || hold_end);

  always_comb begin
    o_desc.admitted = burst_admit;
    o_desc.cfg      = burst_cfg_r;
    o_desc.n_eff    = (N_W'(hold_idx) << LANE_SHIFT) + N_W'(hold_lanes);
    o_desc.src      = burst_src;
    o_desc.seq      = burst_seq;
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, in_valid, in_lanes, admit, free_slot, hold_tlast};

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
  assign desc_owed = desc_owed_r || (hold_valid && hold_first);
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
      if (hold_valid) begin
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
    if (hold_valid) begin
      shadow_r[shadow_wr_r].stamp <= check_time_r;
      shadow_r[shadow_wr_r].side  <= hold_side;
      shadow_r[shadow_wr_r].data  <= hold_data;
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
  assert property (@(posedge i_clk) !i_rst_n || !(hold_valid && hold_first) || !desc_owed_r);
  a_desc_by_last :
  assert property (@(posedge i_clk) !i_rst_n || !(hold_valid && hold_end && desc_owed)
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
    @(posedge i_clk) disable iff (!i_rst_n) (hold_valid && hold_first) |-> !desc_owed_r;
  endproperty

  property p_desc_by_last;
    @(posedge i_clk) disable iff (!i_rst_n) (hold_valid && hold_end && desc_owed) |-> o_desc_valid;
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
