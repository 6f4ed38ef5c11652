module bcr_eq_solve
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // schedule
    input  logic [ EQ_TS_W-1:0] i_now,
    output logic [EQ_SLOTS-1:0] o_slot_free,
    input  logic                i_desc_valid,
    input  eq_desc_t            i_desc,
    input  logic                i_train_valid,
    input  eq_train_t           i_train,
    output logic                o_job_valid,
    output eq_job_t             o_job,

    // results of the read stream
    input logic                i_w_valid,
    input logic [   EST_W-1:0] i_w,
    input logic                i_r_valid,
    input r_set_t              i_r,
    input logic                i_p_valid,
    input p_set_t              i_p,
    input logic     [ET_W-1:0] i_et,

    // set to the filter
    output logic       o_set_valid,
    output tap_set_t   o_set,
    output eq_record_t o_set_rec,

    // tap table access
    input  logic        i_tbl_req_valid,
    input  eq_tbl_req_t i_tbl_req,
    output logic        o_tbl_ack,
    output eq_tbl_rsp_t o_tbl_rsp,

    // events
    output logic o_ev_solved,
    output logic o_ev_fb_quality,
    output logic o_ev_fb_short,
    output logic o_ev_fb_busy,
    output logic o_ev_fb_identity,
    output logic o_ev_seq_err
);

  logic job_valid;
  eq_job_t job;
  logic job_end;

  bcr_eq_sched u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (i_now),
      .o_slot_free  (o_slot_free),
      .i_desc_valid (i_desc_valid),
      .i_desc       (i_desc),
      .i_train_valid(i_train_valid),
      .i_train      (i_train),
      .o_job_valid  (job_valid),
      .o_job        (job),
      .o_job_end    (job_end)
  );

  assign o_job_valid = job_valid;
  assign o_job = job;

  // running job
  logic [EQ_SEQ_W-1:0] seq_r;
  logic [LAMBDA_W-1:0] lambda_r;
  logic [EQ_THR_W-1:0] thr_r;
  logic [EST_W-1:0] step_r;
  p_set_t p_r;
  logic [ET_W-1:0] et_r;

  always_ff @(posedge i_clk) begin
    if (job_valid) begin
      seq_r <= job.seq;
      lambda_r <= job.cfg.lambda;
      thr_r <= job.cfg.thr;
    end
    if (i_w_valid) begin
      step_r <= i_w;
    end
    if (i_p_valid) begin
      p_r  <= i_p;
      et_r <= i_et;
    end
  end

  // elimination
  logic gj_valid;
  gj_out_t gj;

  bcr_eq_gj u_gj (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_r_valid),
      .i_r     (i_r),
      .i_lambda(lambda_r),
      .o_valid (gj_valid),
      .o_gj    (gj)
  );

  // The taps start in the cycle the later of the two inputs arrives, so P is taken from the
  // port in that cycle and from its register after it. A registered start would end one cycle
  // past the job length.
  logic w_have_r;
  logic r_have_r;
  logic gj_have_r;
  logic p_have_r;
  logic taps_started_r;
  logic done_r;
  logic taps_go;
  p_set_t taps_p;
  logic [ET_W-1:0] taps_et;

  assign taps_go = (gj_have_r || gj_valid) && (p_have_r || i_p_valid) && !taps_started_r;
  assign taps_p = p_have_r ? p_r : i_p;
  assign taps_et = p_have_r ? et_r : i_et;

  logic taps_valid;
  tap_set_t taps;
  logic fit_ok;
  logic [QUAL_EQ_W-1:0] quality;

  bcr_eq_taps u_taps (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (taps_go),
      .i_gj     (gj),
      .i_p      (taps_p),
      .i_et     (taps_et),
      .i_thr    (thr_r),
      .o_valid  (taps_valid),
      .o_taps   (taps),
      .o_fit_ok (fit_ok),
      .o_quality(quality)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_have_r <= 1'b0;
      r_have_r <= 1'b0;
      gj_have_r <= 1'b0;
      p_have_r <= 1'b0;
      taps_started_r <= 1'b0;
      done_r <= 1'b0;
    end else if (job_valid) begin
      w_have_r <= 1'b0;
      r_have_r <= 1'b0;
      gj_have_r <= 1'b0;
      p_have_r <= 1'b0;
      taps_started_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      w_have_r <= w_have_r || i_w_valid;
      r_have_r <= r_have_r || i_r_valid;
      gj_have_r <= gj_have_r || gj_valid;
      p_have_r <= p_have_r || i_p_valid;
      taps_started_r <= taps_started_r || taps_go;
      done_r <= done_r || taps_valid;
    end
  end

  // solved sets and the tap table
  eq_result_t result;

  assign result = '{
          taps: taps,
          reliable: fit_ok,
          quality: quality,
          step: step_r,
          seq: seq_r
      };

  bcr_eq_table u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_desc_valid    (i_desc_valid),
      .i_desc          (i_desc),
      .i_train_valid   (i_train_valid),
      .i_train         (i_train),
      .i_job_valid     (job_valid),
      .i_job_seq       (job.seq),
      .i_res_valid     (taps_valid),
      .i_res           (result),
      .o_set_valid     (o_set_valid),
      .o_set           (o_set),
      .o_set_rec       (o_set_rec),
      .i_tbl_req_valid (i_tbl_req_valid),
      .i_tbl_req       (i_tbl_req),
      .o_tbl_ack       (o_tbl_ack),
      .o_tbl_rsp       (o_tbl_rsp),
      .o_ev_solved     (o_ev_solved),
      .o_ev_fb_quality (o_ev_fb_quality),
      .o_ev_fb_short   (o_ev_fb_short),
      .o_ev_fb_busy    (o_ev_fb_busy),
      .o_ev_fb_identity(o_ev_fb_identity),
      .o_ev_seq_err    (o_ev_seq_err)
  );

  // checks
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (job_valid) begin
      busy_r <= 1'b1;
    end else if (job_end) begin
      busy_r <= 1'b0;
    end
  end

  property p_one_job;
    @(posedge i_clk) disable iff (!i_rst_n) job_valid |-> !busy_r || job_end;
  endproperty

  property p_w_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_w_valid |-> busy_r && !w_have_r && !job_valid;
  endproperty

  property p_r_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> busy_r && !r_have_r && !job_valid;
  endproperty

  property p_p_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_p_valid |-> busy_r && !p_have_r && !job_valid;
  endproperty

  property p_gj_once;
    @(posedge i_clk) disable iff (!i_rst_n) gj_valid |-> r_have_r && !gj_have_r;
  endproperty

  property p_taps_once;
    @(posedge i_clk) disable iff (!i_rst_n) taps_valid |-> taps_started_r && !done_r;
  endproperty

  // the set is in the buffer when the engine frees
  property p_done_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) job_end |-> done_r && w_have_r;
  endproperty

  a_one_job :
  assert property (p_one_job);
  a_w_once :
  assert property (p_w_once);
  a_r_once :
  assert property (p_r_once);
  a_p_once :
  assert property (p_p_once);
  a_gj_once :
  assert property (p_gj_once);
  a_taps_once :
  assert property (p_taps_once);
  a_done_in_time :
  assert property (p_done_in_time);

endmodule
