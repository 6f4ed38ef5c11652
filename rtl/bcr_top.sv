module bcr_top
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic                  i_s_tvalid,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [TUSER_IN_W-1:0] i_s_tuser,
    input logic                  i_s_tlast,

    // output stream
    output logic                   o_m_tvalid,
    input  logic                   i_m_tready,
    output logic [     BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_OUT_W-1:0] o_m_tuser,
    output logic                   o_m_tlast,

    // apb
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    output logic o_irq
);

  // elaboration checks
  bcr_build_checks #(
      .LINE_BEATS   (DELAY_BEATS),
      .LINE_NEED    (PASSES_MAX * PASS_CYCLES_MAX + FRONT_CYCLES + BACK_CYCLES),
      .QUEUE_ENTRIES(QUEUE_DEPTH),
      .LINE_BURSTS  (BURSTS_IN_LINE),
      .SEQUENCE_W   (SEQ_W),
      .SEQUENCE_SPAN(QUEUE_DEPTH + BUF_DEPTH)
  ) u_build_checks ();

  if (N_MAX % 64 != 0 || N_MAX < N_MIN) begin : g_bad_n_max
    $error("N_MAX must be a multiple of 64 and at least N_MIN");
  end
  if (M_MAX < 1 || 2 * M_MAX >= N_MIN) begin : g_bad_m_max
    $error("M_MAX out of range");
  end
  if (BUF_DEPTH < BUF_NEED) begin : g_bad_buffer
    $error("output buffer shallower than the sync wait and stall");
  end

  // configuration
  cfg_t cfg;

  // ingress
  logic [TS_W-1:0] now;
  logic [SLOTS-1:0] slot_free;
  logic alloc_valid;
  logic [SLOT_W-1:0] alloc_slot;
  logic tap_valid;
  beat_t tap_data;
  tap_side_t tap_side;
  logic desc_valid;
  desc_t desc;
  logic dl_valid;
  beat_t dl_data;
  side_t dl_side;

  // estimator
  logic z_valid;
  zbeat_t z_data;
  tap_side_t z_side;
  logic [C0_W-1:0] c0;
  logic store_rd_en;
  logic [SLOT_W-1:0] store_rd_slot;
  logic [WIN_BEAT_W-1:0] store_rd_beat;
  zbeat_t store_rd_data;
  logic ctx_free;
  logic job_valid;
  job_t job;
  logic lag_valid;
  lag_pair_t lag;
  logic end_valid;
  job_end_t job_end;

  // results
  logic res_valid;
  res_entry_t res;
  logic res_pop;
  logic res_push;
  logic [SEQ_W-1:0] res_push_seq;

  // source table
  logic tbl_req;
  tbl_req_t tbl;
  logic tbl_ack;
  logic [31:0] tbl_rdata;
  logic tbl_clear;
  logic [SRCS-1:0] tbl_valid;

  // correction
  logic nco_valid;
  beat_t nco_data;
  pipe_side_t nco_side;
  logic cpe_valid;
  beat_t cpe_data;
  pipe_side_t cpe_side;
  logic sync_valid;
  beat_t sync_data;
  pipe_side_t sync_side;
  logic dec_valid;
  sync_dec_t dec;
  beat_t out_data;

  // events
  events_t events;
  logic ev_burst_in;
  logic ev_framing_err;
  logic ev_truncated;
  logic ev_estimated;
  logic ev_fb_quality;
  logic ev_fb_short;
  logic ev_fb_busy;
  logic ev_no_stored;
  logic ev_seq_err;
  logic ev_slips_valid;
  logic [SLIP_W-1:0] ev_slips;
  logic [1:0] ev_sync_absent;
  logic ev_dropped_beat;
  logic ev_overrun_burst;
  logic ev_lost_burst;

  bcr_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (i_s_tvalid),
      .i_s_tdata       (beat_t'(i_s_tdata)),
      .i_s_tuser       (tuser_in_t'(i_s_tuser)),
      .i_s_tlast       (i_s_tlast),
      .i_est_cfg       (cfg.est),
      .o_now           (now),
      .i_slot_free     (slot_free),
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

  bcr_pow4 u_pow4 (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tap_valid(tap_valid),
      .i_tap_data (tap_data),
      .i_tap_side (tap_side),
      .o_z_valid  (z_valid),
      .o_z_data   (z_data),
      .o_z_side   (z_side),
      .o_c0       (c0),
      .i_rd_en    (store_rd_en),
      .i_rd_slot  (store_rd_slot),
      .i_rd_beat  (store_rd_beat),
      .o_rd_data  (store_rd_data)
  );

  bcr_xcorr u_xcorr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (now),
      .i_alloc_valid(alloc_valid),
      .i_alloc_slot (alloc_slot),
      .o_slot_free  (slot_free),
      .i_z_valid    (z_valid),
      .i_z_data     (z_data),
      .i_z_side     (z_side),
      .i_c0         (c0),
      .o_rd_en      (store_rd_en),
      .o_rd_slot    (store_rd_slot),
      .o_rd_beat    (store_rd_beat),
      .i_rd_data    (store_rd_data),
      .i_ctx_free   (ctx_free),
      .o_job_valid  (job_valid),
      .o_job        (job),
      .o_lag_valid  (lag_valid),
      .o_lag        (lag),
      .o_end_valid  (end_valid),
      .o_end        (job_end)
  );

  bcr_solve u_solve (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_desc_valid   (desc_valid),
      .i_desc         (desc),
      .o_ctx_free     (ctx_free),
      .i_job_valid    (job_valid),
      .i_job          (job),
      .i_lag_valid    (lag_valid),
      .i_lag          (lag),
      .i_end_valid    (end_valid),
      .i_end          (job_end),
      .o_res_valid    (res_valid),
      .o_res          (res),
      .i_res_pop      (res_pop),
      .o_res_push     (res_push),
      .o_res_push_seq (res_push_seq),
      .i_tbl_req      (tbl_req),
      .i_tbl          (tbl),
      .o_tbl_ack      (tbl_ack),
      .o_tbl_rdata    (tbl_rdata),
      .i_tbl_clear    (tbl_clear),
      .o_tbl_valid    (tbl_valid),
      .o_ev_estimated (ev_estimated),
      .o_ev_fb_quality(ev_fb_quality),
      .o_ev_fb_short  (ev_fb_short),
      .o_ev_fb_busy   (ev_fb_busy),
      .o_ev_no_stored (ev_no_stored)
  );

  bcr_nco u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (dl_valid),
      .i_data      (dl_data),
      .i_side      (dl_side),
      .i_res_valid (res_valid),
      .i_res       (res),
      .o_res_pop   (res_pop),
      .o_valid     (nco_valid),
      .o_data      (nco_data),
      .o_side      (nco_side),
      .o_ev_seq_err(ev_seq_err)
  );

  bcr_cpe u_cpe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cpe_l         (cfg.cpe_l),
      .i_valid         (nco_valid),
      .i_data          (nco_data),
      .i_side          (nco_side),
      .o_valid         (cpe_valid),
      .o_data          (cpe_data),
      .o_side          (cpe_side),
      .o_ev_slips_valid(ev_slips_valid),
      .o_ev_slips      (ev_slips)
  );

  bcr_sync u_sync (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sync_word     (cfg.sync_word),
      .i_sync_off      (cfg.sync_off),
      .i_sync_thr      (cfg.sync_thr),
      .i_valid         (cpe_valid),
      .i_data          (cpe_data),
      .i_side          (cpe_side),
      .o_valid         (sync_valid),
      .o_data          (sync_data),
      .o_side          (sync_side),
      .o_dec_valid     (dec_valid),
      .o_dec           (dec),
      .o_ev_sync_absent(ev_sync_absent)
  );

  bcr_egress u_egress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (sync_valid),
      .i_data            (sync_data),
      .i_side            (sync_side),
      .i_dec_valid       (dec_valid),
      .i_dec             (dec),
      .o_m_tvalid        (o_m_tvalid),
      .i_m_tready        (i_m_tready),
      .o_m_tdata         (out_data),
      .o_m_tuser         (o_m_tuser),
      .o_m_tlast         (o_m_tlast),
      .o_ev_dropped_beat (ev_dropped_beat),
      .o_ev_overrun_burst(ev_overrun_burst),
      .o_ev_lost_burst   (ev_lost_burst)
  );

  assign o_m_tdata = BEAT_W'(out_data);

  bcr_regs u_regs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_pready   (o_pready),
      .o_prdata   (o_prdata),
      .o_pslverr  (o_pslverr),
      .o_cfg      (cfg),
      .o_tbl_req  (tbl_req),
      .o_tbl      (tbl),
      .i_tbl_ack  (tbl_ack),
      .i_tbl_rdata(tbl_rdata),
      .o_tbl_clear(tbl_clear),
      .i_tbl_valid(tbl_valid),
      .i_events   (events),
      .o_irq      (o_irq)
  );

  // event collection
  assign events.burst_in = ev_burst_in;
  assign events.framing_err = ev_framing_err;
  assign events.truncated = ev_truncated;
  assign events.estimated = ev_estimated;
  assign events.fb_quality = ev_fb_quality;
  assign events.fb_short = ev_fb_short;
  assign events.fb_busy = ev_fb_busy;
  assign events.no_stored = ev_no_stored;
  assign events.sync_absent = ev_sync_absent;
  assign events.slips_valid = ev_slips_valid;
  assign events.slips = ev_slips;
  assign events.dropped_beat = ev_dropped_beat;
  assign events.overrun_burst = ev_overrun_burst;
  assign events.lost_burst = ev_lost_burst;
  assign events.seq_err = ev_seq_err;

  // checks
  property p_no_output_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_m_tvalid;
  endproperty

  property p_result_ready_at_first_beat;
    @(posedge i_clk) disable iff (!i_rst_n) dl_valid && dl_side.first |-> res_valid;
  endproperty

  property p_result_seq_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
    dl_valid && dl_side.first && res_valid |-> res.seq == dl_side.seq;
  endproperty

  property p_no_seq_error;
    @(posedge i_clk) disable iff (!i_rst_n) !ev_seq_err;
  endproperty

  // results enter the queue in burst order
  logic [SEQ_W-1:0] push_seq_expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_expected_r <= '0;
    end else if (res_push) begin
      push_seq_expected_r <= res_push_seq + SEQ_W'(1);
    end
  end

  property p_push_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) res_push |-> res_push_seq == push_seq_expected_r;
  endproperty

  a_no_output_in_reset :
  assert property (p_no_output_in_reset);
  a_result_ready_at_first_beat :
  assert property (p_result_ready_at_first_beat);
  a_result_seq_matches :
  assert property (p_result_seq_matches);
  a_no_seq_error :
  assert property (p_no_seq_error);
  a_push_in_order :
  assert property (p_push_in_order);

endmodule
