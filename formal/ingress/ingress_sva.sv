module bcr_ingress_sva
  import bcr_pkg::*;
#(
    parameter int DELAY = 8
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_s_tvalid,
    input beat_t     i_s_tdata,
    input tuser_in_t i_s_tuser,
    input logic      i_s_tlast,
    input logic      o_dl_valid,
    input beat_t     o_dl_data,
    input side_t     o_dl_side,
    input logic      o_ev_burst_in,
    input logic      o_ev_framing_err,
    input logic      o_ev_truncated
);

  localparam int STAGES = DELAY - 1;
  localparam int GAP_W = $clog2(START_SPACING + 1);

  // framing model, one port beat a cycle
  logic                  open_r;
  logic                  discard_r;
  logic [     GAP_W-1:0] since_r;
  logic [     SEQ_W-1:0] seq_r;
  logic                  port_start;
  logic                  accept;
  logic                  keep;
  logic                  stray;
  logic [LANE_CNT_W-1:0] port_lanes;

  assign port_start = i_s_tvalid && i_s_tuser.start;
  assign accept = port_start && (since_r == GAP_W'(START_SPACING));
  assign keep = accept || (i_s_tvalid && !i_s_tuser.start && open_r);
  assign stray      = (port_start && !accept)
                   || (i_s_tvalid && !i_s_tuser.start && !open_r && !discard_r);

  always_comb begin
    port_lanes = LANE_CNT_W'(LANES);
    if (i_s_tlast && (i_s_tuser.lanes >= LANE_CNT_W'(1))
        && (i_s_tuser.lanes <= LANE_CNT_W'(LANES))) begin
      port_lanes = i_s_tuser.lanes;
    end
  end

  // the beat waits one cycle to learn whether it ends its burst
  logic                   held_r;
  beat_t                  held_data_r;
  logic                   held_tlast_r;
  logic                   held_first_r;
  logic  [LANE_CNT_W-1:0] held_lanes_r;
  logic  [     SEQ_W-1:0] held_seq_r;
  logic  [     SRC_W-1:0] held_src_r;
  logic                   held_last;
  side_t                  held_side;

  assign held_last = held_tlast_r || !i_s_tvalid || i_s_tuser.start;

  always_comb begin
    held_side.first = held_first_r;
    held_side.last  = held_last;
    held_side.lanes = held_lanes_r;
    held_side.src   = held_src_r;
    held_side.seq   = held_seq_r;
    held_side.trunc = held_last && !held_tlast_r;
  end

  // expected delay line output and events
  logic  [STAGES-1:0] expect_valid_r;
  side_t [STAGES-1:0] expect_side_r;
  beat_t [STAGES-1:0] expect_data_r;
  logic  [       1:0] expect_framing_r;
  logic  [       1:0] expect_burst_r;
  logic               expect_trunc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r           <= 1'b0;
      discard_r        <= 1'b0;
      since_r          <= GAP_W'(START_SPACING);
      seq_r            <= '0;
      held_r           <= 1'b0;
      expect_valid_r   <= '0;
      expect_framing_r <= '0;
      expect_burst_r   <= '0;
      expect_trunc_r   <= 1'b0;
    end else begin
      if (accept) begin
        since_r <= GAP_W'(1);
        seq_r   <= seq_r + 1'b1;
      end else if (since_r != GAP_W'(START_SPACING)) begin
        since_r <= since_r + 1'b1;
      end

      if (!i_s_tvalid) begin
        open_r <= 1'b0;
      end else if (i_s_tuser.start) begin
        open_r    <= accept && !i_s_tlast;
        discard_r <= !accept && !i_s_tlast;
      end else if (i_s_tlast) begin
        open_r    <= 1'b0;
        discard_r <= 1'b0;
      end

      held_r           <= keep;
      expect_valid_r   <= {expect_valid_r[STAGES-2:0], held_r};
      expect_framing_r <= {expect_framing_r[0], stray};
      expect_burst_r   <= {expect_burst_r[0], accept};
      expect_trunc_r   <= held_r && held_side.trunc;
    end
  end

  always_ff @(posedge i_clk) begin
    expect_side_r <= {expect_side_r[STAGES-2:0], held_side};
    expect_data_r <= {expect_data_r[STAGES-2:0], held_data_r};
    if (keep) begin
      held_data_r  <= i_s_tdata;
      held_tlast_r <= i_s_tlast;
      held_first_r <= accept;
      held_lanes_r <= port_lanes;
    end
    if (accept) begin
      held_seq_r <= seq_r;
      held_src_r <= i_s_tuser.src;
    end
  end

  // every accepted beat leaves the line DELAY cycles after the port, with its own tag
  a_line_valid :
  assert property (@(posedge i_clk) !i_rst_n || (o_dl_valid == expect_valid_r[STAGES-1]));
  a_line_data :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid
                   || (o_dl_data == expect_data_r[STAGES-1]));
  a_line_side :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid
                   || (o_dl_side == expect_side_r[STAGES-1]));
  a_framing_event :
  assert property (@(posedge i_clk) !i_rst_n || (o_ev_framing_err == expect_framing_r[1]));
  a_burst_event :
  assert property (@(posedge i_clk) !i_rst_n || (o_ev_burst_in == expect_burst_r[1]));
  a_trunc_event :
  assert property (@(posedge i_clk) !i_rst_n || (o_ev_truncated == expect_trunc_r));

endmodule
