module bcr_latency_check
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // window beats at the tap, before bcr_pow4
    input logic                      i_win_valid,
    input logic                      i_win_last,
    input logic     [LANE_CNT_W-1:0] i_win_lanes,
    input logic                      i_admit,
    input logic     [    SLOT_W-1:0] i_slot,
    input est_cfg_t                  i_cfg,
    input logic     [      TS_W-1:0] i_t_first,
    input logic     [     SRC_W-1:0] i_src,

    // data, never constrained
    input zbeat_t            i_z_data,
    input logic   [C0_W-1:0] i_c0,
    input zbeat_t            i_rd_data,

    // result pops and source table traffic
    input logic     i_res_pop,
    input logic     i_tbl_req,
    input tbl_req_t i_tbl,
    input logic     i_tbl_clear,

    // picks the burst whose latency is followed
    input logic i_watch
);

  // tap to z through bcr_pow4
  localparam int Z_LAT = 2;
  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int GAP_W = $clog2(START_SPACING + 1);
  localparam int BEATS_W = WIN_BEAT_W + 1;
  localparam int BOUND_W = 16;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // the proof starts in reset and stays out of it
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // window model
  logic                   open_r;
  logic     [BEATS_W-1:0] beat_r;
  logic                   admit_r;
  logic     [ SLOT_W-1:0] slot_r;
  est_cfg_t               cfg_r;
  logic     [   TS_W-1:0] t_first_r;
  logic     [  SRC_W-1:0] src_r;
  logic     [  SEQ_W-1:0] seq_r;
  logic     [  GAP_W-1:0] since_r;

  logic                   win_first;
  logic     [BEATS_W-1:0] win_beat;
  logic                   win_admit;
  logic     [ SLOT_W-1:0] win_slot;
  est_cfg_t               win_cfg;
  logic     [   TS_W-1:0] win_t_first;
  logic     [  SRC_W-1:0] win_src;
  logic                   win_full;
  logic                   cfg_ok;

  logic     [  SLOTS-1:0] slot_free;

  assign win_first = i_win_valid && !open_r;
  assign win_beat = win_first ? '0 : beat_r;
  assign win_admit = win_first ? i_admit : admit_r;
  assign win_slot = win_first ? i_slot : slot_r;
  assign win_cfg = win_first ? i_cfg : cfg_r;
  assign win_t_first = win_first ? i_t_first : t_first_r;
  assign win_src = win_first ? i_src : src_r;
  assign win_full = (BEATS_W'(win_cfg.n >> LANE_SHIFT) == win_beat + 1'b1);

  assign cfg_ok = ((i_cfg.n & N_W'(N_STEP - 1)) == '0) && (int'(i_cfg.n) >= N_MIN)
      && (int'(i_cfg.n) <= N_MAX) && (int'(i_cfg.m) >= 1) && (int'(i_cfg.m) <= M_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      beat_r  <= '0;
      seq_r   <= '0;
      since_r <= GAP_W'(START_SPACING);
    end else begin
      if (i_win_valid) begin
        open_r <= !i_win_last;
        beat_r <= win_beat + 1'b1;
      end
      if (i_win_valid && i_win_last) begin
        seq_r <= seq_r + 1'b1;
      end
      if (win_first) begin
        since_r <= GAP_W'(1);
      end else if (since_r != GAP_W'(START_SPACING)) begin
        since_r <= since_r + 1'b1;
      end
    end
    if (win_first) begin
      admit_r   <= i_admit;
      slot_r    <= i_slot;
      cfg_r     <= i_cfg;
      t_first_r <= i_t_first;
      src_r     <= i_src;
    end
  end

  // tap, allocation and descriptor as bcr_ingress drives them
  logic      tap_valid;
  tap_side_t tap_side;
  logic      alloc_valid;
  logic      desc_valid;
  desc_t     desc;

  assign tap_valid   = i_win_valid && win_admit;
  assign alloc_valid = tap_valid && win_first;

  always_comb begin
    tap_side.t_first = win_t_first;
    tap_side.cfg     = win_cfg;
    tap_side.seq     = seq_r;
    tap_side.slot    = win_slot;
    tap_side.lanes   = i_win_lanes;
    tap_side.last    = i_win_last;
    tap_side.first   = win_first;
  end

  assign desc_valid = i_win_valid && i_win_last;

  always_comb begin
    desc.admitted = win_admit;
    desc.cfg      = win_cfg;
    desc.n_eff    = (N_W'(win_beat) << LANE_SHIFT) + N_W'(i_win_lanes);
    desc.src      = win_src;
    desc.seq      = seq_r;
  end

  // z beats, Z_LAT cycles after the tap
  logic      [Z_LAT-1:0] z_valid_d;
  tap_side_t             z_side_d  [Z_LAT];
  logic                  z_valid;
  tap_side_t             z_side;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      z_valid_d <= '0;
    end else begin
      z_valid_d <= {z_valid_d[Z_LAT-2:0], tap_valid};
    end
    z_side_d[0] <= tap_side;
    for (int stage = 1; stage < Z_LAT; stage++) begin
      z_side_d[stage] <= z_side_d[stage-1];
    end
  end

  assign z_valid = z_valid_d[Z_LAT-1];
  assign z_side  = z_side_d[Z_LAT-1];

  // time stamp
  logic [TS_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // correlator and solver
  logic                        ctx_free;
  logic                        job_valid;
  job_t                        job;
  logic                        lag_valid;
  lag_pair_t                   lag;
  logic                        end_valid;
  job_end_t                    job_end;
  logic                        rd_en;
  logic       [    SLOT_W-1:0] rd_slot;
  logic       [WIN_BEAT_W-1:0] rd_beat;
  logic                        res_valid;
  res_entry_t                  res;
  logic                        res_push;
  logic       [     SEQ_W-1:0] res_push_seq;
  logic                        tbl_ack;
  logic       [          31:0] tbl_rdata;
  logic       [      SRCS-1:0] tbl_valid;
  logic       [           4:0] events;

  bcr_xcorr u_xcorr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (now_r),
      .i_alloc_valid(alloc_valid),
      .i_alloc_slot (win_slot),
      .o_slot_free  (slot_free),
      .i_z_valid    (z_valid),
      .i_z_data     (i_z_data),
      .i_z_side     (z_side),
      .i_c0         (i_c0),
      .o_rd_en      (rd_en),
      .o_rd_slot    (rd_slot),
      .o_rd_beat    (rd_beat),
      .i_rd_data    (i_rd_data),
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
      .i_res_pop      (i_res_pop),
      .o_res_push     (res_push),
      .o_res_push_seq (res_push_seq),
      .i_tbl_req      (i_tbl_req),
      .i_tbl          (i_tbl),
      .o_tbl_ack      (tbl_ack),
      .o_tbl_rdata    (tbl_rdata),
      .i_tbl_clear    (i_tbl_clear),
      .o_tbl_valid    (tbl_valid),
      .o_ev_estimated (events[0]),
      .o_ev_fb_quality(events[1]),
      .o_ev_fb_short  (events[2]),
      .o_ev_fb_busy   (events[3]),
      .o_ev_no_stored (events[4])
  );

  // entries in the result queue, counted from the pushes
  logic [COUNT_W-1:0] res_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_count_r <= '0;
    end else begin
      res_count_r <= res_count_r + COUNT_W'(res_push) - COUNT_W'(i_res_pop);
    end
  end

  // The delay line bounds the bursts in flight, and the NCO pops each entry as its burst
  // leaves the line. That keeps the result queue from filling, which is assumed here.
  always_comb begin
    assume (i_rst_n == started_r);
    if (open_r) begin
      assume (i_win_valid);
    end
    if (win_first) begin
      assume (since_r == GAP_W'(START_SPACING));
      assume (cfg_ok);
      assume (!i_admit || slot_free[i_slot]);
    end
    if (i_win_valid && win_full) begin
      assume (i_win_last);
    end
    if (i_win_valid) begin
      assume (i_win_last ? ((i_win_lanes != '0) && (int'(i_win_lanes) <= LANES))
                         : (int'(i_win_lanes) == LANES));
    end
    assume (!i_res_pop || res_valid);
    assume (int'(res_count_r) + int'(res_push) < QUEUE_DEPTH);
  end

  // a job that starts on its first z beat is the estimator found idle
  logic               z_first_r;
  logic [  SEQ_W-1:0] z_seq_r;
  logic [BEATS_W-1:0] z_beats_r;
  logic               live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      z_first_r <= 1'b0;
    end else begin
      z_first_r <= z_valid && z_side.first;
    end
    z_seq_r <= z_side.seq;
    if (z_valid) begin
      z_beats_r <= z_side.first ? BEATS_W'(1) : z_beats_r + 1'b1;
    end
  end

  assign live = z_first_r && job_valid && (job.seq == z_seq_r);

  // a burst that finds the result of the burst before it in the queue has no earlier result
  // outstanding, as results are pushed in burst order
  logic [SEQ_W-1:0] pushed_seq_r;
  logic             idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_seq_r <= '1;
    end else if (res_push) begin
      pushed_seq_r <= res_push_seq;
    end
  end

  assign idle = live && (pushed_seq_r == z_seq_r - 1'b1);

  // cycles from the window's last z beat to the result in the queue
  function automatic logic [BOUND_W-1:0] bound(input logic [M_W-1:0] m,
                                               input logic [BEATS_W-1:0] beats);
    logic [BOUND_W-1:0] passes;
    logic [BOUND_W-1:0] pass_len;
    passes   = BOUND_W'((int'(m) + 1) / 2);
    pass_len = (int'(beats) > SOLVE_PASS_MIN) ? BOUND_W'(beats) : BOUND_W'(SOLVE_PASS_MIN);
    return passes * pass_len - BOUND_W'(beats) + BOUND_W'(BACK_CYCLES);
  endfunction

  logic               watch_r;
  logic               watch_ended_r;
  logic [  SEQ_W-1:0] watch_seq_r;
  logic [    M_W-1:0] watch_m_r;
  logic [BOUND_W-1:0] watch_bound_r;
  logic [BOUND_W-1:0] watch_count_r;
  logic               watch_start;
  logic               watch_open;
  logic               watch_pushed;
  logic               watch_last;
  logic [BEATS_W-1:0] last_beats;

  // the job is seen one cycle after its first z beat, which may be followed by the last
  assign watch_start  = !watch_r && idle && i_watch;
  assign watch_open   = (watch_r && !watch_ended_r) || watch_start;
  assign watch_pushed = watch_r && res_push && (res_push_seq == watch_seq_r);
  assign watch_last   = watch_open && z_valid && z_side.last;
  assign last_beats   = z_side.first ? BEATS_W'(1) : z_beats_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r       <= 1'b0;
      watch_ended_r <= 1'b0;
    end else if (watch_pushed) begin
      watch_r <= 1'b0;
    end else if (watch_start) begin
      watch_r       <= 1'b1;
      watch_ended_r <= watch_last;
    end else if (watch_last) begin
      watch_ended_r <= 1'b1;
    end
    if (!watch_r) begin
      watch_seq_r <= z_seq_r;
      watch_m_r   <= job.m;
    end
    if (watch_last) begin
      watch_bound_r <= bound(watch_r ? watch_m_r : job.m, last_beats);
      watch_count_r <= BOUND_W'(1);
    end else begin
      watch_count_r <= watch_count_r + 1'b1;
    end
  end

  // the result is in the queue by the bound
  a_latency :
  assert property (@(posedge i_clk) !started_r || !watch_r || !watch_ended_r
                   || watch_pushed || (watch_count_r < watch_bound_r));

  // the window's last beat is the last z beat of the followed burst
  a_watch_beat :
  assert property (@(posedge i_clk) !started_r || !watch_open || !z_valid
                   || (z_side.seq == (watch_r ? watch_seq_r : z_seq_r)));

  // the bound is met exactly
  c_push_at_bound :
  cover property (@(posedge i_clk) started_r && watch_pushed && watch_ended_r
                  && (watch_count_r == watch_bound_r));

endmodule
