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

  if (DELAY < 6) begin : g_bad_delay
    $error("bcr_eq_ingress: DELAY %0d is under 6", DELAY);
  end

  if ((1 << LANE_SHIFT) != LANES) begin : g_bad_lanes
    $error("bcr_eq_ingress: LANES %0d is not a power of two", LANES);
  end

  typedef struct packed {
    eq_side_t side;
    beat_t    data;
  } line_word_t;

  // time base
  logic [EQ_TS_W-1:0] now_r;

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

  // time of the registered beat
  logic [EQ_TS_W-1:0] in_time_r;

  always_ff @(posedge i_clk) begin
    if (i_s_tvalid) begin
      in_time_r <= now_r;
    end
  end

  // admission, settings and bank sampled with the first beat in the register
  logic  [EQ_SLOT_W-1:0] free_slot;
  logic                  admit;
  logic                  snap_en;
  bank_t                 start_bank;

  always_comb begin
    free_slot = '0;
    for (int slot = EQ_SLOTS - 1; slot >= 0; slot--) begin
      if (i_slot_free[slot]) begin
        free_slot = EQ_SLOT_W'(slot);
      end
    end
  end

  assign admit = |i_slot_free;
  assign snap_en = take_start && admit;
  assign start_bank = i_cfg.bank ? i_bank1 : i_bank0;

  // burst fields, loaded with the first beat
  logic    [  EQ_SEQ_W-1:0] seq_r;
  logic    [  EQ_SEQ_W-1:0] burst_seq_r;
  logic    [     SRC_W-1:0] burst_src_r;
  eq_cfg_t                  burst_cfg_r;
  logic    [   EQ_TS_W-1:0] burst_time_r;
  logic                     burst_admit_r;
  logic    [ EQ_SLOT_W-1:0] burst_slot_r;
  logic    [BEAT_IDX_W-1:0] burst_train_end_r;
  logic    [BEAT_IDX_W-1:0] start_train_end;

  assign start_train_end = BEAT_IDX_W'((i_cfg.t >> LANE_SHIFT) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (take_start) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_start) begin
      burst_seq_r       <= seq_r;
      burst_src_r       <= in_user_r.src;
      burst_cfg_r       <= i_cfg;
      burst_time_r      <= in_time_r;
      burst_admit_r     <= admit;
      burst_slot_r      <= free_slot;
      burst_train_end_r <= start_train_end;
    end
  end

  // training position of the beat
  logic [BEAT_IDX_W-1:0] train_next_r;
  logic                  train_open_r;
  logic [BEAT_IDX_W-1:0] beat_idx;
  logic                  beat_train;
  logic                  beat_train_end;

  always_comb begin
    if (take_start) begin
      beat_idx       = '0;
      beat_train     = 1'b1;
      beat_train_end = (start_train_end == '0);
    end else begin
      beat_idx       = train_next_r;
      beat_train     = train_open_r;
      beat_train_end = train_open_r && (train_next_r == burst_train_end_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_open_r <= 1'b0;
    end else if (take) begin
      train_open_r <= beat_train && !beat_train_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      train_next_r <= beat_idx + 1'b1;
    end
  end

  // look-ahead stage
  logic                   hold_valid_r;
  beat_t                  hold_data_r;
  logic                   hold_first_r;
  logic                   hold_tlast_r;
  logic  [LANE_CNT_W-1:0] hold_lanes_r;
  logic                   hold_train_r;
  logic                   hold_train_end_r;
  logic  [BEAT_IDX_W-1:0] hold_idx_r;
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
      hold_data_r      <= in_data_r;
      hold_first_r     <= take_start;
      hold_tlast_r     <= in_last_r;
      hold_lanes_r     <= in_lanes;
      hold_train_r     <= beat_train;
      hold_train_end_r <= beat_train_end;
      hold_idx_r       <= beat_idx;
    end
  end

  // The held beat is the last of its burst on tlast, and also when the beat
  // behind it is idle or carries any start, accepted or not.
  logic     hold_end;
  logic     hold_trunc;
  eq_side_t hold_side;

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

  // descriptor
  assign o_desc_valid = hold_valid_r && hold_first_r;

  always_comb begin
    o_desc.t_first  = burst_time_r;
    o_desc.cfg      = burst_cfg_r;
    o_desc.slot     = burst_slot_r;
    o_desc.admitted = burst_admit_r;
    o_desc.src      = burst_src_r;
    o_desc.seq      = burst_seq_r;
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

  assign hold_part  = hold_tlast_r && (hold_lanes_r != LANE_CNT_W'(LANES));
  assign train_full = hold_valid_r && hold_train_end_r && !hold_part;
  assign train_cut  = hold_valid_r && hold_train_r && hold_end && !train_full;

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
      train_r.slot        <= burst_slot_r;
      train_r.seq         <= burst_seq_r;
    end
  end

  assign o_train_valid = train_valid_r;
  assign o_train = train_r;

  // training store and references
  logic store_wr_en;

  assign store_wr_en = hold_valid_r && burst_admit_r && hold_train_r;

  bcr_eq_ingress_store u_store (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr_en    (store_wr_en),
      .i_wr_slot  (burst_slot_r),
      .i_wr_beat  (hold_idx_r),
      .i_wr_data  (hold_data_r),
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
      .WIDTH     ($bits(line_word_t)),
      .DELAY     (LINE_DELAY),
      .BANK_DEPTH(LINE_BANK_DEPTH)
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
      line_valid_r <= {line_valid_r[LINE_DELAY-2:0], hold_valid_r};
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
    store_wr_en |-> (int'(hold_idx_r) < (int'(burst_cfg_r.t) >> LANE_SHIFT));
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
