module bcr_solve
  import bcr_pkg::*;
  import bcr_solve_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // descriptors
    input logic  i_desc_valid,
    input desc_t i_desc,

    // jobs from bcr_xcorr
    output logic      o_ctx_free,
    input  logic      i_job_valid,
    input  job_t      i_job,
    input  logic      i_lag_valid,
    input  lag_pair_t i_lag,
    input  logic      i_end_valid,
    input  job_end_t  i_end,

    // result queue
    output logic                   o_res_valid,
    output res_entry_t             o_res,
    input  logic                   i_res_pop,
    output logic                   o_res_push,
    output logic       [SEQ_W-1:0] o_res_push_seq,

    // source table access
    input  logic                i_tbl_req,
    input  tbl_req_t            i_tbl,
    output logic                o_tbl_ack,
    output logic     [    31:0] o_tbl_rdata,
    input  logic                i_tbl_clear,
    output logic     [SRCS-1:0] o_tbl_valid,

    // events
    output logic o_ev_estimated,
    output logic o_ev_fb_quality,
    output logic o_ev_fb_short,
    output logic o_ev_fb_busy,
    output logic o_ev_no_stored
);

  localparam int Q_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int END_PTR_W = $clog2(END_DEPTH);
  localparam int JOB_PTR_W = $clog2(JOBS_MAX);
  localparam int CTX_IDX_W = $clog2(CONTEXTS);

  typedef enum logic [1:0] {
    CAP_EMPTY,
    CAP_PENDING,
    CAP_HAVE
  } cap_state_e;

  // the table entry of a queued burst, followed from its read on
  typedef struct packed {
    cap_state_e       state;
    logic             valid;
    logic [TBL_W-1:0] data;
  } cap_t;

  // descriptors
  desc_t             desc_head;
  desc_t             desc_next;
  logic              head_present;
  logic              next_present;
  logic  [Q_PTR_W:0] desc_count;
  logic              push;

  bcr_solve_queue #(
      .WIDTH($bits(desc_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_desc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_desc_valid),
      .i_data      (i_desc),
      .i_pop       (push),
      .o_valid     (head_present),
      .o_data      (desc_head),
      .o_next_valid(next_present),
      .o_next      (desc_next),
      .o_count     (desc_count)
  );

  // job ends in burst order
  job_end_t               end_head;
  logic     [END_PTR_W:0] end_count;
  logic                   end_pop;

  bcr_solve_fifo #(
      .WIDTH($bits(job_end_t)),
      .DEPTH(END_DEPTH)
  ) u_end (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_end_valid),
      .i_data (i_end),
      .i_pop  (end_pop),
      .o_head (end_head),
      .o_count(end_count)
  );

  // Contexts are held from the job start to its last lag pair only, because the pass pipeline
  // carries all a job needs from then on. Its estimate waits in the done queue, and jobs_open_r
  // keeps the number of jobs between start and push within the depth of that queue.
  logic       [ CONTEXTS-1:0] ctx_valid_r;
  logic       [ CONTEXTS-1:0] ctx_valid_next;
  logic       [    SEQ_W-1:0] ctx_seq_r      [CONTEXTS];
  logic       [      M_W-1:0] ctx_m_r        [CONTEXTS];
  logic       [   PASS_W-1:0] ctx_pass_r     [CONTEXTS];
  logic       [  JOB_PTR_W:0] jobs_open_r;
  logic       [  JOB_PTR_W:0] jobs_open_next;
  logic                       ctx_free_r;
  logic       [ CONTEXTS-1:0] lag_hit;
  logic       [ CONTEXTS-1:0] end_hit;
  logic       [CTX_IDX_W-1:0] lag_ctx;
  logic       [CTX_IDX_W-1:0] end_ctx;
  logic       [CTX_IDX_W-1:0] job_ctx;
  logic                       job_seq_open;
  logic                       end_seq_open;
  logic       [  CTX_IDX_W:0] ctx_free_count;
  pass_meta_t                 lag_meta;
  logic       [   PASS_W-1:0] lag_passes;
  logic                       lag_valid;
  logic                       done_pop;

  always_comb begin
    lag_ctx = '0;
    end_ctx = '0;
    job_ctx = '0;
    ctx_free_count = '0;
    job_seq_open = 1'b0;
    end_seq_open = 1'b0;
    for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
      lag_hit[ctx] = ctx_valid_r[ctx] && (ctx_seq_r[ctx] == i_lag.seq);
      end_seq_open = end_seq_open || (ctx_valid_r[ctx] && (ctx_seq_r[ctx] == i_end.seq));
      job_seq_open = job_seq_open || (ctx_valid_r[ctx] && (ctx_seq_r[ctx] == i_job.seq));
      end_hit[ctx] = i_end_valid && (i_end.status != JOB_DONE) && ctx_valid_r[ctx]
          && (ctx_seq_r[ctx] == i_end.seq);
      if (lag_hit[ctx]) begin
        lag_ctx = CTX_IDX_W'(ctx);
      end
      if (end_hit[ctx]) begin
        end_ctx = CTX_IDX_W'(ctx);
      end
      if (!ctx_valid_r[ctx]) begin
        job_ctx = CTX_IDX_W'(ctx);
        ctx_free_count = ctx_free_count + 1'b1;
      end
    end
  end

  assign lag_valid  = i_lag_valid && (lag_hit != '0);
  assign lag_passes = PASS_W'(((M_W + 1)'(ctx_m_r[lag_ctx]) + 1'b1) >> 1);

  always_comb begin
    lag_meta.seq = i_lag.seq;
    lag_meta.m = ctx_m_r[lag_ctx];
    lag_meta.pass = i_lag.pass;
    lag_meta.first = i_lag.pass == PASS_W'(1);
    lag_meta.last = i_lag.pass == lag_passes;
    lag_meta.b_used = (M_W + 1)'({i_lag.pass, 1'b0}) <= (M_W + 1)'(ctx_m_r[lag_ctx]);
  end

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      ctx_valid_next[ctx] = ctx_valid_r[ctx];
      if (i_job_valid && (int'(job_ctx) == ctx)) begin
        ctx_valid_next[ctx] = 1'b1;
      end else if ((lag_valid && lag_hit[ctx] && lag_meta.last) || end_hit[ctx]) begin
        ctx_valid_next[ctx] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= '0;
    end else begin
      ctx_valid_r <= ctx_valid_next;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (i_job_valid && (int'(job_ctx) == ctx)) begin
        ctx_seq_r[ctx]  <= i_job.seq;
        ctx_m_r[ctx]    <= i_job.m;
        ctx_pass_r[ctx] <= PASS_W'(1);
      end else if (lag_valid && lag_hit[ctx]) begin
        ctx_pass_r[ctx] <= ctx_pass_r[ctx] + 1'b1;
      end
    end
  end

  // jobs from their start until the head takes their estimate
  assign jobs_open_next = jobs_open_r + (JOB_PTR_W + 1)'(i_job_valid)
      - (JOB_PTR_W + 1)'(end_hit != '0) - (JOB_PTR_W + 1)'(done_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_open_r <= '0;
    end else begin
      jobs_open_r <= jobs_open_next;
    end
  end

  // The flag of a cycle is formed a cycle ahead from the state of that cycle, which already
  // counts the job that arrives in the cycle before, and leaves from a register. A job started
  // with it arrives in the next cycle, and as bcr_xcorr never starts in two cycles in a row, no
  // job arrives in between to take the context or the place in the done queue that it found.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_free_r <= 1'b1;
    end else begin
      ctx_free_r <= (ctx_valid_next != '1) && (int'(jobs_open_next) < JOBS_MAX);
    end
  end

  assign o_ctx_free = ctx_free_r;

  // lag pairs to estimates
  logic  pass_done_valid;
  done_t pass_done;

  bcr_solve_pass u_pass (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (lag_valid),
      .i_meta      (lag_meta),
      .i_lag_a     (i_lag.lag_a),
      .i_lag_b     (i_lag.lag_b),
      .i_c0        (i_lag.c0),
      .o_done_valid(pass_done_valid),
      .o_done      (pass_done)
  );

  done_t               done_head;
  logic  [JOB_PTR_W:0] done_count;

  bcr_solve_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(JOBS_MAX)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pass_done_valid),
      .i_data (pass_done),
      .i_pop  (done_pop),
      .o_head (done_head),
      .o_count(done_count)
  );

  // source table
  logic [SRCS-1:0] tbl_valid_r;
  logic ram_en;
  logic ram_we;
  logic [SRC_W-1:0] ram_addr;
  logic [TBL_W-1:0] ram_wdata;
  logic [TBL_W-1:0] ram_rdata;

  bcr_ram_1p #(
      .WIDTH(TBL_W),
      .DEPTH(SRCS)
  ) u_table (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // head of the burst order
  logic head_admitted;
  logic head_short;
  logic head_short_any;
  logic end_ready;
  logic head_end_ok;
  logic head_job_done;
  logic head_done_ok;
  logic head_estimated;
  logic head_pass;
  logic res_full;
  logic hw_write;
  cap_t cap_head_r;
  cap_t cap_next_r;
  logic head_cur_valid;
  logic [TBL_W-1:0] head_cur_data;
  logic [Q_PTR_W:0] res_count;

  assign head_admitted = desc_head.admitted;
  assign head_short = (int'(desc_head.n_eff) < N_MIN)
      || ((N_W + 1)'(desc_head.n_eff) <= (N_W + 1)'({desc_head.cfg.m, 1'b0}));
  assign end_ready = end_count != '0;
  assign head_end_ok = !head_admitted || end_ready;
  assign head_job_done = head_admitted && end_ready && (end_head.status == JOB_DONE);
  assign head_done_ok = !head_job_done || (done_count != '0);
  assign head_short_any = head_short || (head_admitted && end_ready && (end_head.status == JOB_SHORT));
  assign head_estimated = head_job_done && !head_short_any;
  assign head_pass = head_estimated && !done_head.d_zero
      && ((desc_head.cfg.thr < done_head.quality)
          || ((desc_head.cfg.thr == done_head.quality) && !done_head.exact));
  assign res_full = int'(res_count) == QUEUE_DEPTH;

  assign push = head_present && head_end_ok && head_done_ok && (cap_head_r.state != CAP_EMPTY)
      && !res_full;
  assign hw_write = push && head_pass;
  assign end_pop = push && head_admitted;
  assign done_pop = push && head_job_done;

  assign head_cur_valid = cap_head_r.valid;
  assign head_cur_data = (cap_head_r.state == CAP_PENDING) ? ram_rdata : cap_head_r.data;

  // table reads for the head and the burst after it, hardware first, then APB
  logic fetch_head;
  logic fetch_next;
  logic [SRC_W-1:0] fetch_src;
  logic fetch_read;
  logic apb_go;
  logic apb_ack_r;
  logic apb_hit_r;
  logic wr_any;
  logic [SRC_W-1:0] wr_idx;
  logic [TBL_W-1:0] wr_data;

  assign fetch_head = head_present && (cap_head_r.state == CAP_EMPTY);
  assign fetch_next = !fetch_head && next_present && (cap_next_r.state == CAP_EMPTY) && !hw_write;
  assign fetch_src = fetch_head ? desc_head.src : desc_next.src;
  assign fetch_read = (fetch_head || fetch_next) && tbl_valid_r[fetch_src];
  assign apb_go = i_tbl_req && !apb_ack_r && !hw_write && !fetch_read;

  assign ram_en = hw_write || fetch_read || (apb_go && (i_tbl.we || tbl_valid_r[i_tbl.idx]));
  assign wr_any = hw_write || (apb_go && i_tbl.we);
  assign wr_idx = hw_write ? desc_head.src : i_tbl.idx;
  assign wr_data = hw_write ? done_head.est : i_tbl.wdata;

  assign ram_we = wr_any;
  assign ram_addr = fetch_read ? fetch_src : wr_idx;
  assign ram_wdata = wr_data;

  // a write lands after a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_valid_r <= '0;
    end else begin
      if (i_tbl_clear) begin
        tbl_valid_r <= '0;
      end
      if (wr_any) begin
        tbl_valid_r[wr_idx] <= 1'b1;
      end
    end
  end

  assign o_tbl_valid = tbl_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_ack_r <= 1'b0;
      apb_hit_r <= 1'b0;
    end else begin
      apb_ack_r <= apb_go;
      apb_hit_r <= apb_go && !i_tbl.we && tbl_valid_r[i_tbl.idx];
    end
  end

  assign o_tbl_ack   = apb_ack_r;
  assign o_tbl_rdata = apb_hit_r ? ram_rdata : '0;

  // Each captured entry follows every later write and clear of its source, so a fallback
  // applies the table as it stands in the cycle before the push.
  function automatic cap_t cap_step(input cap_t cap, input logic fetch, input logic fetch_valid,
                                    input logic [SRC_W-1:0] src, input logic [TBL_W-1:0] rdata,
                                    input logic write, input logic [SRC_W-1:0] write_idx,
                                    input logic [TBL_W-1:0] write_data, input logic clear);
    cap_t current;
    cap_t next;
    current = cap;
    if (fetch) begin
      current.state = fetch_valid ? CAP_PENDING : CAP_HAVE;
      current.valid = fetch_valid;
      current.data  = '0;
    end else if (cap.state == CAP_PENDING) begin
      current.state = CAP_HAVE;
      current.data  = rdata;
    end
    next = current;
    if (current.state != CAP_EMPTY) begin
      if (write && (write_idx == src)) begin
        next.state = CAP_HAVE;
        next.valid = 1'b1;
        next.data  = write_data;
      end else if (clear) begin
        next.valid = 1'b0;
      end
    end
    return next;
  endfunction

  cap_t cap_head_step;
  cap_t cap_next_step;

  assign cap_head_step = cap_step(
      cap_head_r,
      fetch_head,
      tbl_valid_r[desc_head.src],
      desc_head.src,
      ram_rdata,
      wr_any,
      wr_idx,
      wr_data,
      i_tbl_clear
  );
  assign cap_next_step = cap_step(
      cap_next_r,
      fetch_next,
      tbl_valid_r[desc_next.src],
      desc_next.src,
      ram_rdata,
      wr_any,
      wr_idx,
      wr_data,
      i_tbl_clear
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_head_r.state <= CAP_EMPTY;
      cap_next_r.state <= CAP_EMPTY;
    end else if (push) begin
      cap_head_r.state <= cap_next_step.state;
      cap_next_r.state <= CAP_EMPTY;
    end else begin
      cap_head_r.state <= cap_head_step.state;
      cap_next_r.state <= cap_next_step.state;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      cap_head_r.valid <= cap_next_step.valid;
      cap_head_r.data  <= cap_next_step.data;
    end else begin
      cap_head_r.valid <= cap_head_step.valid;
      cap_head_r.data  <= cap_head_step.data;
    end
    cap_next_r.valid <= cap_next_step.valid;
    cap_next_r.data  <= cap_next_step.data;
  end

  // result of the head
  res_entry_t head_res;

  always_comb begin
    head_res.seq = desc_head.seq;
    head_res.res.est = head_estimated ? done_head.est : '0;
    head_res.res.quality = head_estimated ? done_head.quality : '0;
    head_res.res.fallback = !head_pass;
    head_res.res.no_stored = !head_pass && !head_cur_valid;
    if (head_pass) begin
      head_res.res.step   = done_head.est;
      head_res.res.reason = FB_NONE;
    end else begin
      head_res.res.step = head_cur_valid ? head_cur_data : '0;
      if (head_short_any) begin
        head_res.res.reason = FB_SHORT;
      end else if (!head_admitted || (end_head.status == JOB_BUSY)) begin
        head_res.res.reason = FB_BUSY;
      end else begin
        head_res.res.reason = FB_QUALITY;
      end
    end
  end

  // result queue
  logic       res_next_valid_unused;
  res_entry_t res_next_unused;

  bcr_solve_queue #(
      .WIDTH($bits(res_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_res (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .i_data      (head_res),
      .i_pop       (i_res_pop),
      .o_valid     (o_res_valid),
      .o_data      (o_res),
      .o_next_valid(res_next_valid_unused),
      .o_next      (res_next_unused),
      .o_count     (res_count)
  );

  // push and events, in the cycle the entry is in the queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_push      <= 1'b0;
      o_ev_estimated  <= 1'b0;
      o_ev_fb_quality <= 1'b0;
      o_ev_fb_short   <= 1'b0;
      o_ev_fb_busy    <= 1'b0;
      o_ev_no_stored  <= 1'b0;
    end else begin
      o_res_push      <= push;
      o_ev_estimated  <= push && head_estimated;
      o_ev_fb_quality <= push && (head_res.res.reason == FB_QUALITY);
      o_ev_fb_short   <= push && (head_res.res.reason == FB_SHORT);
      o_ev_fb_busy    <= push && (head_res.res.reason == FB_BUSY);
      o_ev_no_stored  <= push && head_res.res.no_stored;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      o_res_push_seq <= desc_head.seq;
    end
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, desc_next, desc_count, res_next_valid_unused, res_next_unused};

  // checks
  logic [SEQ_W-1:0] desc_seq_r;
  logic [SEQ_W-1:0] res_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_seq_r <= '0;
      res_seq_r  <= '0;
    end else begin
      if (i_desc_valid) begin
        desc_seq_r <= i_desc.seq + 1'b1;
      end
      if (push) begin
        res_seq_r <= desc_head.seq + 1'b1;
      end
    end
  end

  property p_desc_order;
    @(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> i_desc.seq == desc_seq_r;
  endproperty

  property p_result_order;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> desc_head.seq == res_seq_r;
  endproperty

  property p_job_has_context;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> (ctx_free_count != '0) && (int'(jobs_open_r) < JOBS_MAX);
  endproperty

  // o_ctx_free relies on jobs that never arrive in two cycles in a row
  property p_jobs_apart;
    @(posedge i_clk) disable iff (!i_rst_n) i_job_valid |=> !i_job_valid;
  endproperty

  // the flag is the free state of this cycle, so no start is held back
  property p_ctx_free_now;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_ctx_free == ((ctx_free_count != '0) && (int'(jobs_open_r) < JOBS_MAX));
  endproperty

  property p_job_new;
    @(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !job_seq_open;
  endproperty

  property p_lag_context;
    @(posedge i_clk) disable iff (!i_rst_n) i_lag_valid |-> $onehot(
        lag_hit
    );
  endproperty

  property p_lag_pass;
    @(posedge i_clk) disable iff (!i_rst_n) lag_valid |-> i_lag.pass == ctx_pass_r[lag_ctx];
  endproperty

  property p_lag_job_m;
    @(posedge i_clk) disable iff (!i_rst_n)
    lag_valid |-> (ctx_m_r[lag_ctx] != '0) && (int'(ctx_m_r[lag_ctx]) <= M_MAX);
  endproperty

  // a job that ends short or busy after its start has sent no lag pair
  property p_end_unstarted;
    @(posedge i_clk) disable iff (!i_rst_n)
    end_hit != '0 |-> (i_end.status == JOB_SHORT) && (ctx_pass_r[end_ctx] == PASS_W'(1));
  endproperty

  property p_end_done_finished;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_end_valid && (i_end.status == JOB_DONE) |-> !end_seq_open;
  endproperty

  property p_end_seq;
    @(posedge i_clk) disable iff (!i_rst_n) end_pop |-> end_head.seq == desc_head.seq;
  endproperty

  property p_done_seq;
    @(posedge i_clk) disable iff (!i_rst_n) done_pop |-> done_head.seq == desc_head.seq;
  endproperty

  property p_end_short_window;
    @(posedge i_clk) disable iff (!i_rst_n)
    end_pop |-> (end_head.status == JOB_SHORT) == head_short
        || (end_head.status == JOB_BUSY);
  endproperty

  property p_jobs_open;
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(jobs_open_r) >= int'(done_count) && int'(jobs_open_r) <= JOBS_MAX;
  endproperty

  // an estimate is applied only when its quality reaches the threshold at least
  property p_unreliable_not_applied;
    @(posedge i_clk) disable iff (!i_rst_n)
    push && !head_res.res.fallback |-> head_estimated && !done_head.d_zero
        && (done_head.quality >= desc_head.cfg.thr) && (head_res.res.step == done_head.est);
  endproperty

  // A one-cycle reset drops the request while the acknowledge of the cycle before is still
  // out, and disable iff reads the reset after the edge has released it, so the check takes
  // the sampled i_rst_n as well.
  property p_table_ack;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_tbl_ack |-> i_tbl_req;
  endproperty

  property p_result_not_full;
    @(posedge i_clk) disable iff (!i_rst_n) !(head_present && res_full);
  endproperty

  a_desc_order :
  assert property (p_desc_order);
  a_result_order :
  assert property (p_result_order);
  a_job_has_context :
  assert property (p_job_has_context);
  a_jobs_apart :
  assert property (p_jobs_apart);
  a_ctx_free_now :
  assert property (p_ctx_free_now);
  a_job_new :
  assert property (p_job_new);
  a_lag_context :
  assert property (p_lag_context);
  a_lag_pass :
  assert property (p_lag_pass);
  a_lag_job_m :
  assert property (p_lag_job_m);
  a_end_unstarted :
  assert property (p_end_unstarted);
  a_end_done_finished :
  assert property (p_end_done_finished);
  a_end_seq :
  assert property (p_end_seq);
  a_done_seq :
  assert property (p_done_seq);
  a_end_short_window :
  assert property (p_end_short_window);
  a_jobs_open :
  assert property (p_jobs_open);
  a_unreliable_not_applied :
  assert property (p_unreliable_not_applied);
  a_table_ack :
  assert property (p_table_ack);
  a_result_not_full :
  assert property (p_result_not_full);

endmodule
