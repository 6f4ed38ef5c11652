module bcr_tr_burst_check
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter bit FULL = 1'b1
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input tr_beat_t  i_dl_beat,
    input logic      i_desc_valid,
    input tr_desc_t  i_desc,
    input logic      i_phase_valid,
    input tr_phase_t i_phase
);

  localparam int IDX_W = TR_BEAT_IDX_W;

  // delayed stream, one beat a cycle from a free index, valid from the second cycle after reset
  (* anyconst *) logic [IDX_W-1:0] base;
  logic [IDX_W-1:0] dl_idx_r;
  logic [      1:0] since_r;
  logic             dl_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_idx_r <= base;
      since_r  <= '0;
    end else begin
      dl_idx_r <= dl_idx_r + 1'b1;
      if (since_r != 2'd3) begin
        since_r <= since_r + 1'b1;
      end
    end
  end

  assign dl_valid = (since_r >= 2'd1);

  logic                         desc_pop;
  logic                         phase_pop;
  logic                         valid;
  beat_t                        beat;
  tr_side_t                     side;
  logic                         m_tvalid;
  logic     [     BEAT_W-1:0]   m_tdata;
  logic     [ TUSER_IN_W-1:0]   m_tuser;
  logic                         m_tlast;
  logic                         srec_valid;
  logic     [  TR_SREC_W-1:0]   srec;
  logic                         erec_valid;
  logic     [  TR_EREC_W-1:0]   erec;
  tr_events_t                   events;

  bcr_tr_interp u_interp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dl_valid   (dl_valid),
      .i_dl_beat    (i_dl_beat),
      .i_dl_idx     (dl_idx_r),
      .i_desc_valid (i_desc_valid),
      .i_desc       (i_desc),
      .o_desc_pop   (desc_pop),
      .i_phase_valid(i_phase_valid),
      .i_phase      (i_phase),
      .o_phase_pop  (phase_pop),
      .o_valid      (valid),
      .o_beat       (beat),
      .o_side       (side)
  );

  bcr_tr_egress u_egress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (valid),
      .i_beat      (beat),
      .i_side      (side),
      .o_m_tvalid  (m_tvalid),
      .o_m_tdata   (m_tdata),
      .o_m_tuser   (m_tuser),
      .o_m_tlast   (m_tlast),
      .o_srec_valid(srec_valid),
      .o_srec      (srec),
      .o_erec_valid(erec_valid),
      .o_erec      (erec),
      .o_events    (events)
  );

  // the induction leaves out the beats' side information and the egress
  bcr_tr_interp_sva #(
      .SIDE(FULL)
  ) u_interp_sva (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dl_valid  (dl_valid),
      .i_dl_idx    (dl_idx_r),
      .i_desc_valid(i_desc_valid),
      .i_desc      (i_desc),
      .i_phase     (i_phase),
      .o_desc_pop  (desc_pop),
      .o_phase_pop (phase_pop),
      .o_valid     (valid),
      .o_side      (side)
  );

  if (FULL) begin : g_egress_sva
    bcr_tr_egress_sva u_egress_sva (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (valid),
        .i_beat      (beat),
        .i_side      (side),
        .o_m_tvalid  (m_tvalid),
        .o_m_tdata   (m_tdata),
        .o_m_tuser   (m_tuser),
        .o_m_tlast   (m_tlast),
        .o_srec_valid(srec_valid),
        .o_srec      (srec),
        .o_erec_valid(erec_valid),
        .o_erec      (erec),
        .o_events    (events)
    );
  end

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // The queues hold a descriptor until its last beat and give a phase entry with every beat. A
  // descriptor comes after the window's two beats and never names a beat that has gone by.
  logic     desc_held_r;
  tr_desc_t desc_r;

  always_ff @(posedge i_clk) begin
    desc_held_r <= i_rst_n && i_desc_valid && !desc_pop;
    desc_r      <= i_desc;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (desc_held_r) begin
      assume (i_desc_valid && (i_desc == desc_r));
    end
    if (i_desc_valid) begin
      assume (since_r >= 2'd3);
      assume (i_desc.len != '0);
      assume (desc_held_r || ($signed(i_desc.first_out - dl_idx_r) >= 0));
    end
    if (phase_pop) begin
      assume (i_phase_valid && (i_phase.shift <= TR_SHIFT_W'(TR_SHIFT_MAX)));
    end
  end

  // The induction needs the beat counter's state, which the script connects to these wires after
  // flattening, because the unit is read apart from its own checks.
  logic                  probe_busy;
  logic [TR_LEN_W-TR_LANE_SHIFT:0] probe_left;

  if (!FULL) begin : g_lemmas
    a_lemma_busy :
    assert property (@(posedge i_clk) !i_rst_n || (probe_busy == u_interp_sva.busy_r));
    a_lemma_left :
    assert property (@(posedge i_clk) !i_rst_n || !probe_busy
                     || (probe_left + u_interp_sva.done_r == u_interp_sva.beats));
    a_lemma_held :
    assert property (@(posedge i_clk) !i_rst_n || !u_interp_sva.busy_r || desc_held_r);
  end

  // reachability
  logic [1:0] ends_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_r <= '0;
    end else if (erec_valid && (ends_r != 2'd3)) begin
      ends_r <= ends_r + 1'b1;
    end
  end

  c_second_burst :
  cover property (@(posedge i_clk) started_r && i_rst_n && srec_valid && (ends_r != '0));
  c_partial :
  cover property (@(posedge i_clk) started_r && i_rst_n && m_tlast && !srec_valid
                  && (m_tuser[LANE_CNT_W+SRC_W:SRC_W+1] != LANE_CNT_W'(LANES)));

endmodule
