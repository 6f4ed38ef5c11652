module bcr_eq_tags_sva
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic       [EQ_TS_W-1:0]   i_now,
    input logic                       i_desc_valid,
    input eq_desc_t                   i_desc,
    input logic                       i_train_valid,
    input eq_train_t                  i_train,
    input logic                       o_job_valid,
    input eq_job_t                    o_job,
    input logic                       i_w_valid,
    input logic       [EST_W-1:0]     i_w,
    input logic                       taps_valid,
    input tap_set_t                   taps,
    input logic                       fit_ok,
    input logic       [QUAL_EQ_W-1:0] quality,
    input logic                       o_set_valid,
    input tap_set_t                   o_set,
    input eq_record_t                 o_set_rec
);

  localparam int DEPTH = EQ_QUEUE_DEPTH;
  localparam int IDX_W = $clog2(DEPTH);
  localparam int RES = 4;
  localparam int RES_W = $clog2(RES);

  // bursts in flight, indexed by the low bits of the sequence number
  logic [IDX_W:0] count_r;
  logic [IDX_W-1:0] head_r;
  logic [EQ_TS_W-1:0] t_first_r[DEPTH];
  logic [SRC_W-1:0] src_r[DEPTH];
  logic [EQ_SEQ_W-1:0] seq_r[DEPTH];
  logic [DEPTH-1:0] admitted_r;
  logic [DEPTH-1:0] short_r;
  logic [DEPTH-1:0] trained_r;
  logic [DEPTH-1:0] ran_r;
  logic [DEPTH-1:0] solved_r;

  // running job
  logic job_r;
  logic [EQ_SEQ_W-1:0] job_seq_r;
  logic [EST_W-1:0] job_w_r;

  // solved sets waiting for their burst
  logic [RES-1:0] res_valid_r;
  logic [EQ_SEQ_W-1:0] res_seq_r[RES];
  tap_set_t res_taps_r[RES];
  logic [RES-1:0] res_fit_r;
  logic [QUAL_EQ_W-1:0] res_quality_r[RES];
  logic [EST_W-1:0] res_step_r[RES];
  logic [RES_W-1:0] res_wr_r;

  logic [IDX_W-1:0] desc_idx;
  logic [IDX_W-1:0] train_idx;
  logic [IDX_W-1:0] job_idx;
  logic [IDX_W-1:0] done_idx;
  logic head_due;
  logic head_short;
  logic head_ready;
  logic res_hit;
  logic [RES_W-1:0] res_hit_idx;
  logic job_fits;

  assign desc_idx = i_desc.seq[IDX_W-1:0];
  assign train_idx = i_train.seq[IDX_W-1:0];
  assign job_idx = o_job.seq[IDX_W-1:0];
  assign done_idx = job_seq_r[IDX_W-1:0];

  assign head_due = (count_r != '0)
      && (EQ_TS_W'(i_now - t_first_r[head_r]) == EQ_TS_W'(EQ_DELAY_BEATS - SET_LEAD));
  assign head_short = short_r[head_r];

  always_comb begin
    res_hit = 1'b0;
    res_hit_idx = '0;
    for (int entry = 0; entry < RES; entry++) begin
      if (res_valid_r[entry] && (res_seq_r[entry] == seq_r[head_r])) begin
        res_hit = 1'b1;
        res_hit_idx = RES_W'(entry);
      end
    end
  end

  // reliable under the spec's rule: admitted, job to its end, long enough, fit passed
  assign head_ready = ran_r[head_r] && solved_r[head_r] && res_hit;

  // a job may start only for a waiting admitted burst with its whole training
  assign job_fits = (count_r != '0)
      && (EQ_SEQ_W'(o_job.seq - seq_r[head_r]) < EQ_SEQ_W'(count_r))
      && (seq_r[job_idx] == o_job.seq) && admitted_r[job_idx] && trained_r[job_idx]
      && !ran_r[job_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      head_r <= '0;
      job_r <= 1'b0;
      res_valid_r <= '0;
      res_wr_r <= '0;
    end else begin
      count_r <= count_r + (IDX_W + 1)'(i_desc_valid) - (IDX_W + 1)'(o_set_valid);
      if (o_set_valid) begin
        head_r <= head_r + 1'b1;
        if (res_hit && ran_r[head_r]) begin
          res_valid_r[res_hit_idx] <= 1'b0;
        end
      end
      if (o_job_valid) begin
        job_r <= 1'b1;
      end else if (taps_valid) begin
        job_r <= 1'b0;
      end
      if (taps_valid) begin
        res_valid_r[res_wr_r] <= 1'b1;
        res_wr_r <= res_wr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_desc_valid) begin
      t_first_r[desc_idx] <= i_desc.t_first;
      src_r[desc_idx] <= i_desc.src;
      seq_r[desc_idx] <= i_desc.seq;
      admitted_r[desc_idx] <= i_desc.admitted;
      short_r[desc_idx] <= 1'b0;
      trained_r[desc_idx] <= 1'b0;
      ran_r[desc_idx] <= 1'b0;
      solved_r[desc_idx] <= 1'b0;
    end
    if (i_train_valid) begin
      short_r[train_idx] <= i_train.short_len || i_train.short_train;
      trained_r[train_idx] <= !i_train.short_train;
    end
    if (o_job_valid) begin
      ran_r[job_idx] <= 1'b1;
      job_seq_r <= o_job.seq;
    end
    if (i_w_valid) begin
      job_w_r <= i_w;
    end
    if (taps_valid) begin
      solved_r[done_idx] <= 1'b1;
      res_seq_r[res_wr_r] <= job_seq_r;
      res_taps_r[res_wr_r] <= taps;
      res_fit_r[res_wr_r] <= fit_ok;
      res_quality_r[res_wr_r] <= quality;
      res_step_r[res_wr_r] <= job_w_r;
    end
  end

  // head burst and its solved set
  logic [SRC_W-1:0] head_src;
  logic [EQ_SEQ_W-1:0] head_seq;
  tap_set_t head_taps;
  logic head_fit;
  logic [QUAL_EQ_W-1:0] head_quality;
  logic [EST_W-1:0] head_step;

  assign head_src = src_r[head_r];
  assign head_seq = seq_r[head_r];
  assign head_taps = res_taps_r[res_hit_idx];
  assign head_fit = res_fit_r[res_hit_idx];
  assign head_quality = res_quality_r[res_hit_idx];
  assign head_step = res_step_r[res_hit_idx];

  // expected record of the head burst
  fb_reason_e want_reason;
  logic want_new;

  assign want_new = admitted_r[head_r] && head_ready && !head_short && head_fit;

  always_comb begin
    if (head_short) begin
      want_reason = FB_SHORT;
    end else if (!head_ready) begin
      want_reason = FB_BUSY;
    end else if (!want_new) begin
      want_reason = FB_QUALITY;
    end else begin
      want_reason = FB_NONE;
    end
  end

  // a set leaves in every cycle a burst is due and in no other, SET_LEAD cycles before its first beat
  a_set_due :
  assert property (@(posedge i_clk) !i_rst_n || (o_set_valid == head_due));

  // the record is the due burst's, which is the oldest one, so none is skipped or repeated
  a_set_seq :
  assert property (@(posedge i_clk) !i_rst_n || !o_set_valid
                   || ((o_set_rec.seq == head_seq) && (o_set_rec.src == head_src)));

  // a new set is the one solved for this burst, with its own step and quality
  a_set_taps :
  assert property (@(posedge i_clk) !i_rst_n || !o_set_valid || (o_set_rec.kind != SET_NEW)
                   || (res_hit && (o_set == head_taps)));
  a_set_kind :
  assert property (@(posedge i_clk) !i_rst_n || !o_set_valid
                   || ((o_set_rec.kind == SET_NEW) == want_new));
  a_set_reason :
  assert property (@(posedge i_clk) !i_rst_n || !o_set_valid || (o_set_rec.reason == want_reason));
  a_set_step :
  assert property (@(posedge i_clk) !i_rst_n || !o_set_valid
                   || (head_ready ? ((o_set_rec.step == head_step)
                                     && (o_set_rec.quality == head_quality))
                                  : ((o_set_rec.step == '0) && (o_set_rec.quality == '0))));

  // jobs run for a waiting burst, and every solved set is applied before it is replaced
  a_job_burst :
  assert property (@(posedge i_clk) !i_rst_n || !o_job_valid || job_fits);
  a_result_job :
  assert property (@(posedge i_clk) !i_rst_n || !taps_valid || job_r);
  a_result_kept :
  assert property (@(posedge i_clk) !i_rst_n || !taps_valid || !res_valid_r[res_wr_r]);

  // more bursts in flight than the queue holds would alias
  a_flight :
  assert property (@(posedge i_clk) !i_rst_n || (int'(count_r) <= DEPTH - 1));

endmodule
