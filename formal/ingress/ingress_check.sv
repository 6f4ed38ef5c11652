module bcr_ingress_check
  import bcr_pkg::*;
#(
    parameter int DELAY = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_s_tvalid,
    input beat_t                 i_s_tdata,
    input tuser_in_t             i_s_tuser,
    input logic                  i_s_tlast,
    input est_cfg_t              i_est_cfg,
    input logic      [SLOTS-1:0] i_slot_free
);

  logic      [  TS_W-1:0] now;
  logic                   alloc_valid;
  logic      [SLOT_W-1:0] alloc_slot;
  logic                   tap_valid;
  beat_t                  tap_data;
  tap_side_t              tap_side;
  logic                   desc_valid;
  desc_t                  desc;
  logic                   dl_valid;
  beat_t                  dl_data;
  side_t                  dl_side;
  logic                   ev_burst_in;
  logic                   ev_framing_err;
  logic                   ev_truncated;

  bcr_ingress #(
      .DELAY(DELAY)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (i_s_tvalid),
      .i_s_tdata       (i_s_tdata),
      .i_s_tuser       (i_s_tuser),
      .i_s_tlast       (i_s_tlast),
      .i_est_cfg       (i_est_cfg),
      .o_now           (now),
      .i_slot_free     (i_slot_free),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_slot    (alloc_slot),
      .o_tap_valid     (tap_valid),
      .o_tap_data      (tap_data),
      .o_tap_side      (tap_side),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .o_dl_valid      (dl_valid),
      .o_dl_data       (dl_data),
      .o_dl_side       (dl_side),
      .o_ev_burst_in   (ev_burst_in),
      .o_ev_framing_err(ev_framing_err),
      .o_ev_truncated  (ev_truncated)
  );

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // N is a multiple of 64 up to N_MAX, and may go below N_MIN so that a whole
  // window fits in the bound.
  logic cfg_ok;

  assign cfg_ok = ((i_est_cfg.n & N_W'(N_STEP - 1)) == '0) && (i_est_cfg.n != '0)
               && (i_est_cfg.n <= N_W'(N_MAX));

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (cfg_ok);
  end

  bcr_ingress_sva #(
      .DELAY(DELAY)
  ) u_sva (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (i_s_tvalid),
      .i_s_tdata       (i_s_tdata),
      .i_s_tuser       (i_s_tuser),
      .i_s_tlast       (i_s_tlast),
      .o_dl_valid      (dl_valid),
      .o_dl_data       (dl_data),
      .o_dl_side       (dl_side),
      .o_ev_burst_in   (ev_burst_in),
      .o_ev_framing_err(ev_framing_err),
      .o_ev_truncated  (ev_truncated)
  );

  // reachability
  c_line_trunc :
  cover property (@(posedge i_clk) started_r && dl_valid && dl_side.trunc);
  c_line_partial :
  cover property (@(posedge i_clk) started_r && dl_valid && dl_side.last
                  && (dl_side.lanes != LANE_CNT_W'(LANES)));
  c_line_third :
  cover property (@(posedge i_clk) started_r && dl_valid && dl_side.first && (dl_side.seq == 2));
  c_framing :
  cover property (@(posedge i_clk) started_r && ev_framing_err);
  c_desc_full :
  cover property (@(posedge i_clk) started_r && desc_valid && (desc.n_eff == desc.cfg.n));

endmodule
