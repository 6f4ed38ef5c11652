module bcr_eq_tags_check
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // free choices of the bursts and of the read stream
    input logic                i_start,
    input logic [   SRC_W-1:0] i_src,
    input eq_cfg_t             i_cfg,
    input logic                i_cut,
    input logic                i_short_len,
    input logic                i_w_now,
    input logic [   EST_W-1:0] i_w,
    input logic                i_r_now,
    input r_set_t              i_r,
    input logic                i_p_now,
    input p_set_t              i_p,
    input logic [    ET_W-1:0] i_et,
    input logic                i_tbl_req_valid,
    input eq_tbl_req_t         i_tbl_req
);

  localparam int TB_CNT_W = $clog2(TB_MAX + 1);
  localparam int JOB_W = ACQ_W + 1;

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // time since reset, as bcr_eq_ingress counts it
  logic [EQ_TS_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // descriptors as bcr_eq_ingress sends them, proved in the ingress proof
  logic [EQ_SLOTS-1:0] slot_free;
  logic [EQ_SLOTS-1:0] slot_free_r;
  logic [EQ_SEQ_W-1:0] seq_r;
  logic [1:0] gap_r;
  eq_desc_t desc;

  always_comb begin
    desc.t_first = now_r - EQ_TS_W'(2);
    desc.cfg = i_cfg;
    desc.slot = slot_free_r[0] ? EQ_SLOT_W'(0) : EQ_SLOT_W'(1);
    desc.admitted = |slot_free_r;
    desc.src = i_src;
    desc.seq = seq_r;
  end

  // one training report per burst: at TB cycles after the descriptor, or earlier when cut
  logic owed_r;
  eq_train_t owed_r_train;
  logic [TB_CNT_W-1:0] owed_left_r;
  logic train_valid;
  eq_train_t train;

  assign train_valid = owed_r && (i_cut || (owed_left_r == TB_CNT_W'(1)));

  always_comb begin
    train = owed_r_train;
    train.short_train = i_cut;
    train.short_len = i_cut || i_short_len;
  end

  always_ff @(posedge i_clk) begin
    slot_free_r <= slot_free;
    if (!i_rst_n) begin
      seq_r <= '0;
      gap_r <= '0;
      owed_r <= 1'b0;
    end else begin
      if (i_start) begin
        seq_r <= seq_r + 1'b1;
        gap_r <= 2'd2;
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
      if (i_start) begin
        owed_r <= 1'b1;
        owed_r_train.seq <= seq_r;
        owed_r_train.slot <= desc.slot;
        owed_left_r <= TB_CNT_W'(i_cfg.t >> $clog2(LANES));
      end else if (train_valid) begin
        owed_r <= 1'b0;
      end else if (owed_r) begin
        owed_left_r <= owed_left_r - 1'b1;
      end
    end
  end

  // read stream of the running job, each result once by the bound of the job length
  logic job_valid;
  eq_job_t job;
  logic job_r;
  logic w_sent_r;
  logic r_sent_r;
  logic p_sent_r;
  logic [JOB_W-1:0] job_age_r;
  logic [JOB_W-1:0] w_limit_r;
  logic [JOB_W-1:0] r_limit_r;
  logic [JOB_W-1:0] p_limit_r;
  logic w_valid;
  logic r_valid;
  logic p_valid;
  logic [JOB_W-1:0] w_limit;
  logic [JOB_W-1:0] r_limit;
  logic [JOB_W-1:0] p_limit;

  // bounds of each legal T and M, found at elaboration
  always_comb begin
    w_limit = '0;
    r_limit = '0;
    p_limit = '0;
    for (int t = T_MIN; t <= T_MAX; t += T_STEP) begin
      for (int m = 1; m <= EQ_M_MAX; m++) begin
        if ((int'(job.cfg.t) == t) && (int'(job.cfg.m) == m)) begin
          w_limit = JOB_W'(foe_cycles(t, m));
          r_limit = JOB_W'((t / LANES) * R_SWEEPS + R_LAT);
          p_limit = JOB_W'(max2((t / LANES) * R_SWEEPS, foe_cycles(t, m))
                           + (t / LANES) * P_SWEEPS + P_LAT);
        end
      end
    end
  end

  assign w_valid = job_r && !w_sent_r && (i_w_now || (job_age_r == w_limit_r));
  assign r_valid = job_r && !r_sent_r && (i_r_now || (job_age_r == r_limit_r));
  assign p_valid = job_r && w_sent_r && !p_sent_r && (i_p_now || (job_age_r == p_limit_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= 1'b0;
    end else if (job_valid) begin
      job_r <= 1'b1;
      w_sent_r <= 1'b0;
      r_sent_r <= 1'b0;
      p_sent_r <= 1'b0;
      job_age_r <= JOB_W'(1);
      w_limit_r <= w_limit;
      r_limit_r <= r_limit;
      p_limit_r <= p_limit;
    end else if (job_r) begin
      job_age_r <= job_age_r + 1'b1;
      w_sent_r <= w_sent_r || w_valid;
      r_sent_r <= r_sent_r || r_valid;
      p_sent_r <= p_sent_r || p_valid;
      if (p_valid) begin
        job_r <= 1'b0;
      end
    end
  end

  // solve outputs, with the result of the taps stand-in, which the proof script makes ports
  logic set_valid;
  tap_set_t set_taps;
  eq_record_t set_rec;
  logic taps_valid;
  tap_set_t taps;
  logic fit_ok;
  logic [QUAL_EQ_W-1:0] quality;

  // table commands are held until their acknowledge
  logic tbl_ack;
  eq_tbl_rsp_t tbl_rsp;
  logic tbl_held_r;
  eq_tbl_req_t tbl_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_held_r <= 1'b0;
    end else begin
      tbl_held_r <= i_tbl_req_valid && !tbl_ack;
    end
    tbl_req_r <= i_tbl_req;
  end

  // T a multiple of 64 from 64 to T_MAX, M from 1 to M_MAX
  logic cfg_ok;

  assign cfg_ok = ((i_cfg.t & T_W'(T_STEP - 1)) == '0) && (i_cfg.t >= T_W'(T_MIN))
               && (i_cfg.t <= T_W'(T_MAX)) && (i_cfg.m >= EQ_M_W'(1))
               && (i_cfg.m <= EQ_M_W'(EQ_M_MAX));

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (cfg_ok);
    // starts are spaced by START_SPACING, after the first two cycles, and a report is owed
    // to the previous burst by the cycle of the next descriptor
    if (i_start) begin
      assume (i_rst_n && (gap_r == '0) && (now_r >= EQ_TS_W'(2)));
      assume (!owed_r || train_valid);
    end
    // a cut training ends at the first beat at the earliest
    if (i_cut) begin
      assume (owed_r);
    end
    if (tbl_held_r) begin
      assume (i_tbl_req_valid && (i_tbl_req == tbl_req_r));
    end
  end

  bcr_eq_solve u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (now_r),
      .o_slot_free     (slot_free),
      .i_desc_valid    (i_start),
      .i_desc          (desc),
      .i_train_valid   (train_valid),
      .i_train         (train),
      .o_job_valid     (job_valid),
      .o_job           (job),
      .i_w_valid       (w_valid),
      .i_w             (i_w),
      .i_r_valid       (r_valid),
      .i_r             (i_r),
      .i_p_valid       (p_valid),
      .i_p             (i_p),
      .i_et            (i_et),
      .o_set_valid     (set_valid),
      .o_set           (set_taps),
      .o_set_rec       (set_rec),
      .i_tbl_req_valid (i_tbl_req_valid),
      .i_tbl_req       (i_tbl_req),
      .o_tbl_ack       (tbl_ack),
      .o_tbl_rsp       (tbl_rsp),
      .o_ev_solved     (),
      .o_ev_fb_quality (),
      .o_ev_fb_short   (),
      .o_ev_fb_busy    (),
      .o_ev_fb_identity(),
      .o_ev_seq_err    (),
      .taps_valid      (taps_valid),
      .taps            (taps),
      .fit_ok          (fit_ok),
      .quality         (quality)
  );

  bcr_eq_tags_sva u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (now_r),
      .i_desc_valid (i_start),
      .i_desc       (desc),
      .i_train_valid(train_valid),
      .i_train      (train),
      .o_job_valid  (job_valid),
      .o_job        (job),
      .i_w_valid    (w_valid),
      .i_w          (i_w),
      .taps_valid   (taps_valid),
      .taps         (taps),
      .fit_ok       (fit_ok),
      .quality      (quality),
      .o_set_valid  (set_valid),
      .o_set        (set_taps),
      .o_set_rec    (set_rec)
  );

  // reachability
  c_set :
  cover property (@(posedge i_clk) started_r && i_rst_n && set_valid);
  c_set_new :
  cover property (@(posedge i_clk) started_r && i_rst_n && set_valid
                  && (set_rec.kind == SET_NEW));
  c_set_busy :
  cover property (@(posedge i_clk) started_r && i_rst_n && set_valid
                  && (set_rec.reason == FB_BUSY));

  logic unused_ok;
  assign unused_ok = &{1'b0, tbl_rsp};

endmodule
