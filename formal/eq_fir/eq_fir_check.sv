module bcr_eq_fir_check
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int ID_W = 3
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic                        i_dl_valid,
    input logic [TRIBS*LANES*ID_W-1:0] i_dl_ids,
    input eq_side_t                    i_dl_side,
    input logic                        i_set_valid,
    input logic [ID_W-1:0]             i_set_id,
    input eq_record_t                  i_set_rec
);

  // Taps and symbols are narrowed to a few free top bits each, the same bits in every tap.
  // The paths under proof move whole words, so a set or a symbol in the wrong place still
  // shows, and the search stays short. Top bits keep the filtered lanes away from zero.
  beat_t    dl_data;
  tap_set_t set;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      dl_data.x[lane].i = {i_dl_ids[(0 * LANES + lane)*ID_W+:ID_W], (SYM_W - ID_W)'(0)};
      dl_data.x[lane].q = {i_dl_ids[(1 * LANES + lane)*ID_W+:ID_W], (SYM_W - ID_W)'(0)};
      dl_data.y[lane].i = {i_dl_ids[(2 * LANES + lane)*ID_W+:ID_W], (SYM_W - ID_W)'(0)};
      dl_data.y[lane].q = {i_dl_ids[(3 * LANES + lane)*ID_W+:ID_W], (SYM_W - ID_W)'(0)};
    end
    for (int tap = 0; tap < NTAPS_ALL; tap++) begin
      set[tap] = {i_set_id, (W_TAP - ID_W)'(0)};
    end
  end

  logic                  m_tvalid;
  logic [    BEAT_W-1:0] m_tdata;
  logic [TUSER_IN_W-1:0] m_tuser;
  logic                  m_tlast;
  logic                  rec_valid;
  eq_record_t            rec;

  bcr_eq_fir u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dl_valid (i_dl_valid),
      .i_dl_data  (dl_data),
      .i_dl_side  (i_dl_side),
      .i_set_valid(i_set_valid),
      .i_set      (set),
      .i_set_rec  (i_set_rec),
      .o_m_tvalid (m_tvalid),
      .o_m_tdata  (m_tdata),
      .o_m_tuser  (m_tuser),
      .o_m_tlast  (m_tlast),
      .o_rec_valid(rec_valid),
      .o_rec      (rec)
  );

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // stream of the delay line: bursts without gaps, starts 3 cycles apart or more,
  // and the set of each burst SET_LEAD cycles ahead of its first beat
  logic                 open_r;
  logic [SET_LEAD-1:0]  set_hist_r;
  logic [1:0]           since_r;
  logic                 in_first;

  assign in_first = i_dl_valid && i_dl_side.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= 1'b0;
      set_hist_r <= '0;
      since_r    <= 2'(START_SPACING);
    end else begin
      if (i_dl_valid) begin
        open_r <= !i_dl_side.last;
      end
      set_hist_r <= {set_hist_r[SET_LEAD-2:0], i_set_valid};
      if (in_first) begin
        since_r <= 2'd1;
      end else if (since_r != 2'(START_SPACING)) begin
        since_r <= since_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (open_r == (i_dl_valid && !i_dl_side.first));
      assume (!in_first || (since_r == 2'(START_SPACING)));
      assume (in_first == set_hist_r[SET_LEAD-1]);
    end
  end

  // reachability
  c_one_beat :
  cover property (@(posedge i_clk) started_r && i_rst_n && rec_valid && m_tlast);
  c_partial :
  cover property (@(posedge i_clk) started_r && i_rst_n && m_tlast
                  && (tuser_in_t'(m_tuser).lanes == LANE_CNT_W'(1)));
  c_back_to_back :
  cover property (@(posedge i_clk) started_r && i_rst_n && u_dut.s1_valid_r
                  && u_dut.s1_side_r.last && u_dut.s0_valid_r && u_dut.s0_side_r.first);

endmodule
