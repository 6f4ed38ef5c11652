module bcr_tr_egress
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // interpolated beat
    input logic     i_valid,
    input beat_t    i_beat,
    input tr_side_t i_side,

    // output stream
    output logic                  o_m_tvalid,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_IN_W-1:0] o_m_tuser,
    output logic                  o_m_tlast,

    // records
    output logic                 o_srec_valid,
    output logic [TR_SREC_W-1:0] o_srec,
    output logic                 o_erec_valid,
    output logic [TR_EREC_W-1:0] o_erec,

    output tr_events_t o_events
);

  if (TR_EGRESS_PIPE != 1) begin : g_bad_pipe
    $error("bcr_tr_egress: TR_EGRESS_PIPE %0d, the unit has one register stage", TR_EGRESS_PIPE);
  end

  // framing
  logic      [LANE_CNT_W-1:0] lanes;
  tuser_in_t                  tuser;
  beat_t                      data;

  assign lanes = i_side.last ? i_side.lanes : LANE_CNT_W'(LANES);
  assign data = mask_lanes(i_beat, lanes);

  assign tuser.lanes = lanes;
  assign tuser.src = i_side.src;
  assign tuser.start = i_side.first;

  // output register, zero outside bursts
  logic                      tvalid_r;
  beat_t                     tdata_r;
  tuser_in_t                 tuser_r;
  logic                      tlast_r;
  logic                      srec_valid_r;
  logic      [TR_SREC_W-1:0] srec_r;
  logic                      erec_valid_r;
  logic      [TR_EREC_W-1:0] erec_r;
  logic                      limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_valid) begin
      tvalid_r     <= 1'b0;
      tdata_r      <= '0;
      tuser_r      <= '0;
      tlast_r      <= 1'b0;
      srec_valid_r <= 1'b0;
      srec_r       <= '0;
      erec_valid_r <= 1'b0;
      erec_r       <= '0;
      limit_r      <= 1'b0;
    end else begin
      tvalid_r     <= 1'b1;
      tdata_r      <= data;
      tuser_r      <= tuser;
      tlast_r      <= i_side.last;
      srec_valid_r <= i_side.first;
      srec_r       <= i_side.first ? TR_SREC_W'(i_side.srec) : '0;
      erec_valid_r <= i_side.last;
      erec_r       <= i_side.last ? TR_EREC_W'(i_side.erec) : '0;
      limit_r      <= i_side.last && i_side.erec.limit;
    end
  end

  assign o_m_tvalid = tvalid_r;
  assign o_m_tdata = tdata_r;
  assign o_m_tuser = tuser_r;
  assign o_m_tlast = tlast_r;
  assign o_srec_valid = srec_valid_r;
  assign o_srec = srec_r;
  assign o_erec_valid = erec_valid_r;
  assign o_erec = erec_r;

  always_comb begin
    o_events = '0;
    o_events.limit = limit_r;
  end

  // checks
  logic in_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r <= 1'b0;
    end else if (i_valid) begin
      in_burst_r <= (in_burst_r || i_side.first) && !i_side.last;
    end
  end

  property p_start_before_last;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_side.last |-> in_burst_r || i_side.first;
  endproperty

  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && i_side.first |-> !in_burst_r;
  endproperty

  // In a one-cycle reset the input is already low while in_burst_r still holds, and
  // disable iff reads the reset after the edge has released it, so the check takes the
  // sampled i_rst_n as well.
  property p_beats_in_row;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && in_burst_r |-> i_valid;
  endproperty

  property p_lanes_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_side.last |-> (i_side.lanes != '0) && (i_side.lanes <= LANE_CNT_W'(LANES));
  endproperty

  a_start_before_last :
  assert property (p_start_before_last);
  a_one_start :
  assert property (p_one_start);
  a_beats_in_row :
  assert property (p_beats_in_row);
  a_lanes_range :
  assert property (p_lanes_range);

endmodule
