module bcr_tr_egress_sva
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_valid,
    input beat_t                 i_beat,
    input tr_side_t              i_side,
    input logic                  o_m_tvalid,
    input logic [    BEAT_W-1:0] o_m_tdata,
    input logic [TUSER_IN_W-1:0] o_m_tuser,
    input logic                  o_m_tlast,
    input logic                  o_srec_valid,
    input logic [ TR_SREC_W-1:0] o_srec,
    input logic                  o_erec_valid,
    input logic [ TR_EREC_W-1:0] o_erec,
    input tr_events_t            o_events
);

  // the beat a cycle later, lanes from the count up zero on the last beat
  logic                   valid_r;
  beat_t                  beat_r;
  tuser_in_t              tuser_r;
  logic                   last_r;
  logic                   first_r;
  tr_srec_t               srec_r;
  tr_erec_t               erec_r;
  logic  [LANE_CNT_W-1:0] lanes;
  beat_t                  beat;
  tr_events_t             events;

  assign lanes = i_side.last ? i_side.lanes : LANE_CNT_W'(LANES);

  always_comb begin
    beat = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(lanes)) begin
        beat.x[lane] = i_beat.x[lane];
        beat.y[lane] = i_beat.y[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
    beat_r        <= beat;
    tuser_r       <= '0;
    tuser_r.start <= i_side.first;
    tuser_r.src   <= i_side.src;
    tuser_r.lanes <= lanes;
    last_r        <= i_side.last;
    first_r       <= i_side.first;
    srec_r        <= i_side.srec;
    erec_r        <= i_side.erec;
  end

  always_comb begin
    events       = '0;
    events.limit = valid_r && last_r && erec_r.limit;
  end

  // a beat in, a beat out, and zero outside bursts
  a_tvalid :
  assert property (@(posedge i_clk) !i_rst_n || (o_m_tvalid == valid_r));
  a_idle :
  assert property (@(posedge i_clk) !i_rst_n || valid_r
                   || ({o_m_tdata, o_m_tuser, o_m_tlast, o_srec_valid, o_srec, o_erec_valid, o_erec}
                       == '0));
  a_tdata :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r || (o_m_tdata == beat_r));
  a_tuser :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r
                   || ((o_m_tuser == tuser_r) && (o_m_tlast == last_r)));

  // records with the first and the last beat
  a_srec :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r
                   || ((o_srec_valid == first_r)
                       && (o_srec == (first_r ? TR_SREC_W'(srec_r) : '0))));
  a_erec :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r
                   || ((o_erec_valid == last_r)
                       && (o_erec == (last_r ? TR_EREC_W'(erec_r) : '0))));
  a_events :
  assert property (@(posedge i_clk) !i_rst_n || (o_events == events));

endmodule
