module bcr_burst_front
  import bcr_pkg::*;
#(
    parameter int DELAY        = 8,
    parameter int BANK_DEPTH   = 128,
    parameter int TIME_W       = 8,
    parameter int SEQUENCE_W   = 8,
    parameter int SLOT_COUNT   = 2,
    parameter int SLOT_INDEX_W = $clog2(SLOT_COUNT),
    parameter int HEAD_W       = 1,
    parameter int SIDE_W       = SEQUENCE_W + SRC_W + LANE_CNT_W + 3,
    parameter int ROW_COPY_W   = 0,
    parameter bit LINE_OUT_REG = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic      i_s_tvalid,
    input beat_t     i_s_tdata,
    input tuser_in_t i_s_tuser,
    input logic      i_s_tlast,

    // time base
    output logic [TIME_W-1:0] o_now,

    // registered beat
    output logic                  o_in_valid,
    output logic [LANE_CNT_W-1:0] o_in_lanes,
    output logic                  o_take_start,
    input  logic [    HEAD_W-1:0] i_head_end,

    // admission
    input  logic [  SLOT_COUNT-1:0] i_slot_free,
    output logic                    o_admit,
    output logic [SLOT_INDEX_W-1:0] o_free_slot,

    // burst fields
    output logic [  SEQUENCE_W-1:0] o_burst_seq,
    output logic [       SRC_W-1:0] o_burst_src,
    output logic [      TIME_W-1:0] o_burst_time,
    output logic                    o_burst_admit,
    output logic [SLOT_INDEX_W-1:0] o_burst_slot,

    // held beat
    output logic                   o_hold_valid,
    output beat_t                  o_hold_data,
    output logic                   o_hold_first,
    output logic                   o_hold_tlast,
    output logic  [LANE_CNT_W-1:0] o_hold_lanes,
    output logic                   o_hold_head,
    output logic                   o_hold_head_end,
    output logic  [    HEAD_W-1:0] o_hold_idx,
    output logic                   o_hold_end,
    output logic  [    SIDE_W-1:0] o_hold_side,

    // delay line output
    output logic               o_dl_valid,
    output beat_t              o_dl_data,
    output logic  [SIDE_W-1:0] o_dl_side,

    // events
    output logic o_ev_burst_in,
    output logic o_ev_framing_err,
    output logic o_ev_truncated
);

  localparam int LINE_DELAY = DELAY - 2;

  if (DELAY < 6) begin : g_bad_delay
    $error("bcr_burst_front: DELAY %0d is under 6", DELAY);
  end

  if (SLOT_COUNT < 2 || SLOT_INDEX_W != $clog2(SLOT_COUNT)) begin : g_bad_slots
    $error(
        "bcr_burst_front: SLOT_COUNT %0d and SLOT_INDEX_W %0d disagree", SLOT_COUNT, SLOT_INDEX_W
    );
  end

  if (SIDE_W != SEQUENCE_W + SRC_W + LANE_CNT_W + 3) begin : g_bad_side
    $error("bcr_burst_front: SIDE_W %0d does not fit the side fields", SIDE_W);
  end

  // The fields and their order are those of side_t and eq_side_t, which differ
  // only in the width of seq, so both blocks can cast the packed side back.
  typedef struct packed {
    logic                  trunc;
    logic [SEQUENCE_W-1:0] seq;
    logic [SRC_W-1:0]      src;
    logic [LANE_CNT_W-1:0] lanes;
    logic                  last;
    logic                  first;
  } hold_side_t;

  typedef struct packed {
    hold_side_t side;
    beat_t      data;
  } line_word_t;

  // time base
  logic [TIME_W-1:0] now_r;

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

  assign o_in_valid = in_valid_r;
  assign o_in_lanes = in_lanes;
  assign o_take_start = take_start;

  // time of the registered beat
  logic [TIME_W-1:0] in_time_r;

  always_ff @(posedge i_clk) begin
    if (i_s_tvalid) begin
      in_time_r <= now_r;
    end
  end

  // admission
  logic [SLOT_INDEX_W-1:0] free_slot;
  logic                    admit;

  always_comb begin
    free_slot = '0;
    for (int slot = SLOT_COUNT - 1; slot >= 0; slot--) begin
      if (i_slot_free[slot]) begin
        free_slot = SLOT_INDEX_W'(slot);
      end
    end
  end

  assign admit = |i_slot_free;

  assign o_admit = admit;
  assign o_free_slot = free_slot;

  // burst fields, loaded with the first beat
  logic [  SEQUENCE_W-1:0] seq_r;
  logic [  SEQUENCE_W-1:0] burst_seq_r;
  logic [       SRC_W-1:0] burst_src_r;
  logic [      TIME_W-1:0] burst_time_r;
  logic                    burst_admit_r;
  logic [SLOT_INDEX_W-1:0] burst_slot_r;
  logic [      HEAD_W-1:0] burst_head_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (take_start) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_start) begin
      burst_seq_r      <= seq_r;
      burst_src_r      <= in_user_r.src;
      burst_time_r     <= in_time_r;
      burst_admit_r    <= admit;
      burst_slot_r     <= free_slot;
      burst_head_end_r <= i_head_end;
    end
  end

  assign o_burst_seq   = burst_seq_r;
  assign o_burst_src   = burst_src_r;
  assign o_burst_time  = burst_time_r;
  assign o_burst_admit = burst_admit_r;
  assign o_burst_slot  = burst_slot_r;

  // head position of the beat
  logic [HEAD_W-1:0] head_next_r;
  logic              head_open_r;
  logic [HEAD_W-1:0] beat_idx;
  logic              beat_head;
  logic              beat_head_end;

  always_comb begin
    if (take_start) begin
      beat_idx      = '0;
      beat_head     = 1'b1;
      beat_head_end = (i_head_end == '0);
    end else begin
      beat_idx      = head_next_r;
      beat_head     = head_open_r;
      beat_head_end = head_open_r && (head_next_r == burst_head_end_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_open_r <= 1'b0;
    end else if (take) begin
      head_open_r <= beat_head && !beat_head_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      head_next_r <= beat_idx + 1'b1;
    end
  end

  // look-ahead stage
  logic                   hold_valid_r;
  beat_t                  hold_data_r;
  logic                   hold_first_r;
  logic                   hold_tlast_r;
  logic  [LANE_CNT_W-1:0] hold_lanes_r;
  logic                   hold_head_r;
  logic                   hold_head_end_r;
  logic  [    HEAD_W-1:0] hold_idx_r;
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
      hold_data_r     <= in_data_r;
      hold_first_r    <= take_start;
      hold_tlast_r    <= in_last_r;
      hold_lanes_r    <= in_lanes;
      hold_head_r     <= beat_head;
      hold_head_end_r <= beat_head_end;
      hold_idx_r      <= beat_idx;
    end
  end

  // The held beat is the last of its burst on tlast, and also when the beat
  // behind it is idle or carries any start, accepted or not.
  logic       hold_end;
  logic       hold_trunc;
  hold_side_t hold_side;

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

  assign o_hold_valid     = hold_valid_r;
  assign o_hold_data      = hold_data_r;
  assign o_hold_first     = hold_first_r;
  assign o_hold_tlast     = hold_tlast_r;
  assign o_hold_lanes     = hold_lanes_r;
  assign o_hold_head      = hold_head_r;
  assign o_hold_head_end  = hold_head_end_r;
  assign o_hold_idx       = hold_idx_r;
  assign o_hold_end       = hold_end;
  assign o_hold_side      = hold_side;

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
      .BANK_DEPTH(BANK_DEPTH),
      .ROW_COPY_W(ROW_COPY_W),
      .OUTPUT_REG(LINE_OUT_REG)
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
  `define BCR_BURST_FRONT_CHECKS
`elsif FORMAL
  `define BCR_BURST_FRONT_CHECKS
`endif

`ifdef BCR_BURST_FRONT_CHECKS
`ifdef FORMAL
  a_first_in_head :
  assert property (@(posedge i_clk) !i_rst_n || !(hold_valid_r && hold_first_r)
                   || (hold_head_r && (hold_idx_r == '0)));
  a_head_end_in_head :
  assert property (@(posedge i_clk) !i_rst_n || !(hold_valid_r && hold_head_end_r) || hold_head_r);
  a_head_index :
  assert property (@(posedge i_clk) !i_rst_n || !(hold_valid_r && hold_head_r)
                   || (hold_idx_r <= burst_head_end_r));
`else
  property p_first_in_head;
    @(posedge i_clk) disable iff (!i_rst_n)
    (hold_valid_r && hold_first_r) |-> hold_head_r && (hold_idx_r == '0);
  endproperty

  property p_head_end_in_head;
    @(posedge i_clk) disable iff (!i_rst_n) (hold_valid_r && hold_head_end_r) |-> hold_head_r;
  endproperty

  property p_head_index;
    @(posedge i_clk) disable iff (!i_rst_n)
    (hold_valid_r && hold_head_r) |-> (hold_idx_r <= burst_head_end_r);
  endproperty

  a_first_in_head :
  assert property (p_first_in_head);
  a_head_end_in_head :
  assert property (p_head_end_in_head);
  a_head_index :
  assert property (p_head_index);
`endif
`endif
  `undef BCR_BURST_FRONT_CHECKS

endmodule
