module bcr_eq_ingress
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int DELAY = EQ_DELAY_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic      i_s_tvalid,
    input beat_t     i_s_tdata,
    input tuser_in_t i_s_tuser,
    input logic      i_s_tlast,

    // settings and training banks
    input eq_cfg_t i_cfg,
    input bank_t   i_bank0,
    input bank_t   i_bank1,

    // time base
    output logic [EQ_TS_W-1:0] o_now,

    // admission
    input logic [EQ_SLOTS-1:0] i_slot_free,

    // descriptor and training
    output logic      o_desc_valid,
    output eq_desc_t  o_desc,
    output logic      o_train_valid,
    output eq_train_t o_train,

    // store reads
    input  logic                       i_rd_en,
    input  logic      [ EQ_SLOT_W-1:0] i_rd_slot,
    input  logic      [BEAT_IDX_W-1:0] i_rd_beat,
    input  rd_tag_t                    i_rd_tag,
    output logic                       o_rd_valid,
    output beat_t                      o_rd_data,
    output ref_beat_t                  o_rd_ref,
    output rd_tag_t                    o_rd_tag,

    // delay line output
    output logic     o_dl_valid,
    output beat_t    o_dl_data,
    output eq_side_t o_dl_side,

    // events
    output logic o_ev_burst_in,
    output logic o_ev_framing_err,
    output logic o_ev_truncated
);

  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int LINE_DELAY = DELAY - 2;
  localparam int LINE_BANK_DEPTH = 256;

  // Each tile column of a delay-line bank takes its own copy of the ram's
  // read-row register, because the single register reached every bit of
  // o_dl_data through a deep buffer tree. The line's output is registered
  // as well, so that the macro read and the row select stay inside the unit.
  localparam int LINE_ROW_COPY_W = 64;

  if ((1 << LANE_SHIFT) != LANES) begin : g_bad_lanes
    $error("bcr_eq_ingress: LANES %0d is not a power of two", LANES);
  end

  // framing, burst fields, training position, look-ahead stage and delay line
  logic                      take_start;
  logic     [BEAT_IDX_W-1:0] start_train_end;
  logic     [ EQ_SLOT_W-1:0] free_slot;
  logic                      admit;
  logic                      in_valid;
  logic     [LANE_CNT_W-1:0] in_lanes;
  logic     [  EQ_SEQ_W-1:0] burst_seq;
  logic     [     SRC_W-1:0] burst_src;
  logic     [   EQ_TS_W-1:0] burst_time;
  logic                      burst_admit;
  logic     [ EQ_SLOT_W-1:0] burst_slot;
  logic                      hold_valid;
  beat_t                     hold_data;
  logic                      hold_first;
  logic                      hold_tlast;
  logic     [LANE_CNT_W-1:0] hold_lanes;
  logic                      hold_train;
  logic                      hold_train_end;
  logic     [BEAT_IDX_W-1:0] hold_idx;
  logic                      hold_end;
  eq_side_t                  hold_side;

  bcr_burst_front #(
      .DELAY       (DELAY),
      .BANK_DEPTH  (LINE_BANK_DEPTH),
      .TIME_W      (EQ_TS_W),
      .SEQUENCE_W  (EQ_SEQ_W),
      .SLOT_COUNT  (EQ_SLOTS),
      .HEAD_W      (BEAT_IDX_W),
      .SIDE_W      ($bits(eq_side_t)),
      .ROW_COPY_W  (LINE_ROW_COPY_W),
      .LINE_OUT_REG(1'b1)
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
      .i_head_end      (start_train_end),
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
      .o_hold_head     (hold_train),
      .o_hold_head_end (hold_train_end),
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

  // settings and bank sampled with the first beat in the register
  logic    snap_en;
  bank_t   start_bank;
  eq_cfg_t burst_cfg_r;

  assign snap_en = take_start && admit;
  assign start_bank = i_cfg.bank ? i_bank1 : i_bank0;
  assign start_train_end = BEAT_IDX_W'((i_cfg.t >> LANE_SHIFT) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (take_start) begin
      burst_cfg_r <= i_cfg;
    end
  end

  // descriptor
  assign o_desc_valid = hold_valid && hold_first;

  always_comb begin
    o_desc.t_first  = burst_time;
    o_desc.cfg      = burst_cfg_r;
    o_desc.slot     = burst_slot;
    o_desc.admitted = burst_admit;
    o_desc.src      = burst_src;
    o_desc.seq      = burst_seq;
  end

  // training done or cut short
  // The beat after the training is in the input register when the last
  // training beat is held, so its lane count settles short_len here even if
  // the burst is cut right after it.
  logic      hold_part;
  logic      train_full;
  logic      train_cut;
  logic      train_valid_r;
  eq_train_t train_r;

  assign hold_part  = hold_tlast && (hold_lanes != LANE_CNT_W'(LANES));
  assign train_full = hold_valid && hold_train_end && !hold_part;
  assign train_cut  = hold_valid && hold_train && hold_end && !train_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_valid_r <= 1'b0;
    end else begin
      train_valid_r <= train_full || train_cut;
    end
  end

  always_ff @(posedge i_clk) begin
    if (train_full || train_cut) begin
      train_r.short_len   <= !train_full || hold_end || (in_lanes < LANE_CNT_W'(HALF));
      train_r.short_train <= !train_full;
      train_r.slot        <= burst_slot;
      train_r.seq         <= burst_seq;
    end
  end

  assign o_train_valid = train_valid_r;
  assign o_train = train_r;

  // training store and references
  logic store_wr_en;

  assign store_wr_en = hold_valid && burst_admit && hold_train;

  bcr_eq_ingress_store u_store (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_en    (store_wr_en),
      .i_wr_slot  (burst_slot),
      .i_wr_beat  (hold_idx),
      .i_wr_data  (hold_data),
      .i_snap_en  (snap_en),
      .i_snap_slot(free_slot),
      .i_snap_bank(start_bank),
      .i_rd_en    (i_rd_en),
      .i_rd_slot  (i_rd_slot),
      .i_rd_beat  (i_rd_beat),
      .i_rd_tag   (i_rd_tag),
      .o_rd_valid (o_rd_valid),
      .o_rd_data  (o_rd_data),
      .o_rd_ref   (o_rd_ref),
      .o_rd_tag   (o_rd_tag)
  );

  logic unused_ok;
  assign unused_ok = &{1'b0, in_valid, hold_side};

  // checks
`ifndef SYNTHESIS
  logic [           2:0] desc_gap_r;
  logic                  train_owed_r;
  logic [  EQ_SEQ_W-1:0] train_seq_r;
  logic [LINE_DELAY-1:0] line_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_gap_r   <= 3'(START_SPACING);
      train_owed_r <= 1'b0;
      line_valid_r <= '0;
    end else begin
      if (o_desc_valid) begin
        desc_gap_r <= 3'(1);
      end else if (desc_gap_r != 3'(START_SPACING)) begin
        desc_gap_r <= desc_gap_r + 1'b1;
      end
      if (o_desc_valid) begin
        train_owed_r <= 1'b1;
        train_seq_r  <= o_desc.seq;
      end else if (o_train_valid) begin
        train_owed_r <= 1'b0;
      end
      line_valid_r <= {line_valid_r[LINE_DELAY-2:0], hold_valid};
    end
  end

  property p_desc_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) o_desc_valid |-> (desc_gap_r == 3'(START_SPACING));
  endproperty

  // one train per accepted burst, and the burst owing it is the newest
  property p_train_owed;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_train_valid |-> train_owed_r && (o_train.seq == train_seq_r);
  endproperty

  property p_train_before_next;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid && train_owed_r) |-> o_train_valid;
  endproperty

  property p_snap_free;
    @(posedge i_clk) disable iff (!i_rst_n) snap_en |-> i_slot_free[free_slot];
  endproperty

  property p_store_beat;
    @(posedge i_clk) disable iff (!i_rst_n)
    store_wr_en |-> (int'(hold_idx) < (int'(burst_cfg_r.t) >> LANE_SHIFT));
  endproperty

  property p_line_count;
    @(posedge i_clk) disable iff (!i_rst_n) o_dl_valid == line_valid_r[LINE_DELAY-1];
  endproperty

  a_desc_spacing :
  assert property (p_desc_spacing);
  a_train_owed :
  assert property (p_train_owed);
  a_train_before_next :
  assert property (p_train_before_next);
  a_snap_free :
  assert property (p_snap_free);
  a_store_beat :
  assert property (p_store_beat);
  a_line_count :
  assert property (p_line_count);
`endif

endmodule
