module bcr_eq_top
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic                  i_s_tvalid,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [TUSER_IN_W-1:0] i_s_tuser,
    input logic                  i_s_tlast,

    // output stream, the input ports of bcr_top
    output logic                  o_m_tvalid,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_IN_W-1:0] o_m_tuser,
    output logic                  o_m_tlast,

    // burst record
    output logic                o_rec_valid,
    output logic [EQ_REC_W-1:0] o_rec,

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
      .LINE_BEATS   (EQ_DELAY_BEATS),
      .LINE_NEED    (TB_MAX + ELIGIBLE_LAT + ACQ_MAX + DEC_LEAD),
      .QUEUE_ENTRIES(EQ_QUEUE_DEPTH),
      .LINE_BURSTS  (EQ_BURSTS_IN_LINE),
      .SEQUENCE_W   (EQ_SEQ_W),
      .SEQUENCE_SPAN(EQ_QUEUE_DEPTH)
  ) u_build_checks ();

  if (NTAPS % 2 != 1 || NTAPS < 3 || HALF >= LANES) begin : g_bad_ntaps
    $error("NTAPS must be odd, at least 3, and reach less than one beat");
  end
  if (T_MAX % T_STEP != 0 || T_MAX < T_MIN || T_MAX > 512) begin : g_bad_t_max
    $error("T_MAX must be a multiple of 64 from 64 to 512");
  end
  if (EQ_M_MAX < 1 || EQ_M_MAX > LANES || 2 * EQ_M_MAX > T_MIN) begin : g_bad_m_max
    $error("M_MAX out of range");
  end
  if (LANES == 64 && NTAPS == 7 && T_MAX == 512 && EQ_M_MAX == 16
      && EQ_DELAY_BEATS > EQ_DELAY_PROD_MAX) begin : g_bad_prod_delay
    $error("production delay line over 256 beats");
  end

  // configuration and training memory
  eq_cfg_t cfg;
  bank_t bank0;
  bank_t bank1;

  // ingress
  logic [EQ_TS_W-1:0] now;
  logic [EQ_SLOTS-1:0] slot_free;
  logic desc_valid;
  eq_desc_t desc;
  logic train_valid;
  eq_train_t train;
  logic dl_valid;
  beat_t dl_data;
  eq_side_t dl_side;

  // store reads
  logic rd_en;
  logic [EQ_SLOT_W-1:0] rd_slot;
  logic [BEAT_IDX_W-1:0] rd_beat;
  rd_tag_t rd_tag;
  logic rd_valid;
  beat_t rd_data;
  ref_beat_t rd_ref;
  rd_tag_t rd_tag_out;

  // job
  logic job_valid;
  eq_job_t job;
  logic w_valid;
  logic [EST_W-1:0] w;
  logic r_valid;
  r_set_t r_set;
  logic p_valid;
  p_set_t p_set;
  logic [ET_W-1:0] et;

  // set to the filter
  logic set_valid;
  tap_set_t set_taps;
  eq_record_t set_rec;
  eq_record_t rec;

  // tap table
  logic tbl_req_valid;
  eq_tbl_req_t tbl_req;
  logic tbl_ack;
  eq_tbl_rsp_t tbl_rsp;

  // events
  eq_events_t events;
  logic ev_burst_in;
  logic ev_framing_err;
  logic ev_truncated;
  logic ev_solved;
  logic ev_fb_quality;
  logic ev_fb_short;
  logic ev_fb_busy;
  logic ev_fb_identity;
  logic ev_seq_err;

  bcr_eq_ingress u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_tvalid     (i_s_tvalid),
      .i_s_tdata      (beat_t'(i_s_tdata)),
      .i_s_tuser      (tuser_in_t'(i_s_tuser)),
      .i_s_tlast      (i_s_tlast),
      .i_cfg          (cfg),
      .i_bank0        (bank0),
      .i_bank1        (bank1),
      .o_now          (now),
      .i_slot_free    (slot_free),
      .o_desc_valid   (desc_valid),
      .o_desc         (desc),
      .o_train_valid  (train_valid),
      .o_train        (train),
      .i_rd_en        (rd_en),
      .i_rd_slot      (rd_slot),
      .i_rd_beat      (rd_beat),
      .i_rd_tag       (rd_tag),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .o_rd_ref       (rd_ref),
      .o_rd_tag       (rd_tag_out),
      .o_dl_valid     (dl_valid),
      .o_dl_data      (dl_data),
      .o_dl_side      (dl_side),
      .o_ev_burst_in  (ev_burst_in),
      .o_ev_framing_err(ev_framing_err),
      .o_ev_truncated (ev_truncated)
  );

  bcr_eq_foe u_foe (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid),
      .i_job      (job),
      .i_rd_valid (rd_valid),
      .i_rd_data  (rd_data),
      .i_rd_ref   (rd_ref),
      .i_rd_tag   (rd_tag_out),
      .o_w_valid  (w_valid),
      .o_w        (w)
  );

  bcr_eq_cov u_cov (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid),
      .i_job      (job),
      .o_rd_en    (rd_en),
      .o_rd_slot  (rd_slot),
      .o_rd_beat  (rd_beat),
      .o_rd_tag   (rd_tag),
      .i_rd_valid (rd_valid),
      .i_rd_data  (rd_data),
      .i_rd_ref   (rd_ref),
      .i_rd_tag   (rd_tag_out),
      .i_w_valid  (w_valid),
      .i_w        (w),
      .o_r_valid  (r_valid),
      .o_r        (r_set),
      .o_p_valid  (p_valid),
      .o_p        (p_set),
      .o_et       (et)
  );

  bcr_eq_solve u_solve (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_now         (now),
      .o_slot_free   (slot_free),
      .i_desc_valid  (desc_valid),
      .i_desc        (desc),
      .i_train_valid (train_valid),
      .i_train       (train),
      .o_job_valid   (job_valid),
      .o_job         (job),
      .i_w_valid     (w_valid),
      .i_w           (w),
      .i_r_valid     (r_valid),
      .i_r           (r_set),
      .i_p_valid     (p_valid),
      .i_p           (p_set),
      .i_et          (et),
      .o_set_valid   (set_valid),
      .o_set         (set_taps),
      .o_set_rec     (set_rec),
      .i_tbl_req_valid(tbl_req_valid),
      .i_tbl_req     (tbl_req),
      .o_tbl_ack     (tbl_ack),
      .o_tbl_rsp     (tbl_rsp),
      .o_ev_solved   (ev_solved),
      .o_ev_fb_quality(ev_fb_quality),
      .o_ev_fb_short (ev_fb_short),
      .o_ev_fb_busy  (ev_fb_busy),
      .o_ev_fb_identity(ev_fb_identity),
      .o_ev_seq_err  (ev_seq_err)
  );

  bcr_eq_fir u_fir (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dl_valid (dl_valid),
      .i_dl_data  (dl_data),
      .i_dl_side  (dl_side),
      .i_set_valid(set_valid),
      .i_set      (set_taps),
      .i_set_rec  (set_rec),
      .o_m_tvalid (o_m_tvalid),
      .o_m_tdata  (o_m_tdata),
      .o_m_tuser  (o_m_tuser),
      .o_m_tlast  (o_m_tlast),
      .o_rec_valid(o_rec_valid),
      .o_rec      (rec)
  );

  assign o_rec = EQ_REC_W'(rec);

  assign events = '{
          seq_err: ev_seq_err,
          fb_identity: ev_fb_identity,
          fb_busy: ev_fb_busy,
          fb_short: ev_fb_short,
          fb_quality: ev_fb_quality,
          solved: ev_solved,
          truncated: ev_truncated,
          framing_err: ev_framing_err,
          burst_in: ev_burst_in
      };

  bcr_eq_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_pready       (o_pready),
      .o_prdata       (o_prdata),
      .o_pslverr      (o_pslverr),
      .o_cfg          (cfg),
      .o_bank0        (bank0),
      .o_bank1        (bank1),
      .o_tbl_req_valid(tbl_req_valid),
      .o_tbl_req      (tbl_req),
      .i_tbl_ack      (tbl_ack),
      .i_tbl_rsp      (tbl_rsp),
      .i_events       (events),
      .o_irq          (o_irq)
  );

endmodule
