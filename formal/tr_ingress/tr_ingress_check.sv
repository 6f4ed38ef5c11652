module bcr_tr_ingress_check
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter bit LINE = 1'b1,
    parameter bit ONE_RESET = 1'b0,
    parameter bit COUNT = 1'b0
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_s_tvalid,
    input tr_beat_t  i_s_tdata,
    input logic      i_g_tvalid,
    input tr_grant_t i_g_tdata,
    input logic      i_pick
);

  logic                         g_tready;
  logic     [      TR_TS_W-1:0] now;
  logic                         beat_valid;
  tr_beat_t                     beat;
  logic     [TR_BEAT_IDX_W-1:0] beat_idx;
  logic                         win_start;
  tr_win_t                      win;
  logic                         dl_valid;
  tr_beat_t                     dl_beat;
  logic     [TR_BEAT_IDX_W-1:0] dl_idx;
  tr_events_t                   events;
  logic                         g_tvalid;

  // The line's proof takes no grants, because the grant model would only slow its deep bound, and
  // its short task keeps one reset, so that every address of the line is known at each step.
  assign g_tvalid = LINE ? 1'b0 : i_g_tvalid;

  bcr_tr_ingress u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_s_tvalid  (i_s_tvalid),
      .i_s_tdata   (i_s_tdata),
      .i_g_tvalid  (g_tvalid),
      .i_g_tdata   (i_g_tdata),
      .o_g_tready  (g_tready),
      .o_now       (now),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .o_beat_idx  (beat_idx),
      .o_win_start (win_start),
      .o_win       (win),
      .o_dl_valid  (dl_valid),
      .o_dl_beat   (dl_beat),
      .o_dl_idx    (dl_idx),
      .o_events    (events)
  );

  if (!COUNT) begin : g_sva
    bcr_tr_ingress_sva #(
        .LINE(LINE)
    ) u_sva (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_s_tvalid  (i_s_tvalid),
        .i_s_tdata   (i_s_tdata),
        .i_g_tvalid  (g_tvalid),
        .i_g_tdata   (i_g_tdata),
        .i_pick      (i_pick),
        .o_g_tready  (g_tready),
        .o_now       (now),
        .o_beat_valid(beat_valid),
        .o_beat      (beat),
        .o_beat_idx  (beat_idx),
        .o_win_start (win_start),
        .o_win       (win),
        .o_dl_valid  (dl_valid),
        .o_dl_beat   (dl_beat),
        .o_dl_idx    (dl_idx),
        .o_events    (events)
    );
  end

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (ONE_RESET && started_r) begin
      assume (i_rst_n);
    end
  end

  // The queue count's induction reads the count, which the script connects to this wire after
  // flattening, because the unit is read apart from its own checks. The model is left out, since
  // its queue would need lemmas of its own.
  logic [$clog2(TR_GRANTS + 1)-1:0] probe_count;

  if (COUNT) begin : g_count
    a_count_range :
    assert property (@(posedge i_clk) !i_rst_n || (int'(probe_count) <= TR_GRANTS));
    a_pop_held :
    assert property (@(posedge i_clk) !i_rst_n || !win_start || (probe_count != '0));
    a_ready_room :
    assert property (@(posedge i_clk) !g_tready || (int'(probe_count) < TR_GRANTS));
  end

  // reachability
  c_second_window :
  cover property (@(posedge i_clk) started_r && win_start && (win.seq == 1));
  c_refusals :
  cover property (@(posedge i_clk) started_r && events.late && events.gap);
  c_overlap :
  cover property (@(posedge i_clk) started_r && events.overlap);
  c_order :
  cover property (@(posedge i_clk) started_r && events.order);
  c_full :
  cover property (@(posedge i_clk) started_r && i_rst_n && i_g_tvalid && !g_tready
                  && beat_valid);

endmodule
