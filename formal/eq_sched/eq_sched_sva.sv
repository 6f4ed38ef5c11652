module bcr_eq_sched_sva
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [ EQ_TS_W-1:0] i_now,
    input logic [EQ_SLOTS-1:0] o_slot_free,
    input logic                i_desc_valid,
    input eq_desc_t            i_desc,
    input logic                i_train_valid,
    input eq_train_t           i_train,
    input logic                o_job_valid,
    input eq_job_t             o_job,
    input logic                o_job_end,
    input logic [EQ_SLOTS-1:0] slot_waiting
);

  // job length of the settings, one row per legal T and M
  function automatic logic [ACQ_W-1:0] job_length(input eq_cfg_t cfg);
    logic [ACQ_W-1:0] length;
    length = ACQ_W'(ACQ_MAX);
    for (int t = T_MIN; t <= T_MAX; t += T_STEP) begin
      for (int m = 1; m <= EQ_M_MAX; m++) begin
        if ((cfg.t == T_W'(t)) && (cfg.m == EQ_M_W'(m))) begin
          length = ACQ_W'(acq_cycles(t, m));
        end
      end
    end
    return length;
  endfunction

  localparam int SUM_W = EQ_TS_W + 1;

  // bursts in the two slots
  logic    [EQ_SLOTS-1:0] pend_r;
  logic    [EQ_SLOTS-1:0] ready_r;
  logic    [EQ_SLOTS-1:0] free_r;
  logic    [EQ_SLOTS-1:0] drop_r;
  logic    [EQ_SLOTS-1:0][EQ_SEQ_W-1:0] seq_r;
  eq_cfg_t [EQ_SLOTS-1:0]               cfg_r;
  logic    [EQ_SLOTS-1:0][ EQ_TS_W-1:0] first_r;
  logic    [EQ_SLOTS-1:0][   ACQ_W-1:0] acq_r;

  // engine, busy until end_r
  logic                   run_r;
  logic    [ EQ_TS_W-1:0] end_r;
  logic    [ EQ_TS_W-1:0] run_first_r;
  logic    [EQ_SLOT_W-1:0] run_slot_r;
  logic                   started_r;
  logic    [EQ_SEQ_W-1:0] last_seq_r;

  // deadline rule (x - c) + ACQ <= EQ_DELAY_LIMIT in this cycle
  logic [EQ_SLOTS-1:0] in_time;
  logic [EQ_SLOTS-1:0] waiting;
  logic [EQ_SLOTS-1:0] drop;
  logic [EQ_SLOTS-1:0] train_hit;
  logic [EQ_SLOT_W-1:0] oldest;
  logic                idle;
  logic                job_end;
  logic                start;

  always_comb begin
    for (int slot = 0; slot < EQ_SLOTS; slot++) begin
      in_time[slot] = SUM_W'(EQ_TS_W'(i_now - first_r[slot])) + SUM_W'(acq_r[slot])
          <= SUM_W'(EQ_DELAY_LIMIT);
      waiting[slot] = pend_r[slot] && ready_r[slot];
      drop[slot] = waiting[slot] && !in_time[slot];
      train_hit[slot] = i_train_valid && pend_r[slot] && (i_train.seq == seq_r[slot]);
    end
    oldest = EQ_SLOT_W'(0);
    if (waiting[1] && (!waiting[0] || (signed'(EQ_SEQ_W'(seq_r[1] - seq_r[0])) < 0))) begin
      oldest = EQ_SLOT_W'(1);
    end
  end

  assign job_end = run_r && (i_now == end_r);
  assign idle = !run_r || job_end;
  assign start = waiting[oldest] && in_time[oldest] && idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r    <= '0;
      ready_r   <= '0;
      free_r    <= '1;
      drop_r    <= '0;
      run_r     <= 1'b0;
      started_r <= 1'b0;
    end else begin
      drop_r <= drop;
      for (int slot = 0; slot < EQ_SLOTS; slot++) begin
        if (drop_r[slot] || (job_end && (int'(run_slot_r) == slot))) begin
          free_r[slot] <= 1'b1;
        end
        if (drop[slot] || (start && (int'(oldest) == slot))) begin
          pend_r[slot] <= 1'b0;
        end
        if (train_hit[slot]) begin
          if (i_train.short_train) begin
            pend_r[slot] <= 1'b0;
            free_r[slot] <= 1'b1;
          end else begin
            ready_r[slot] <= 1'b1;
          end
        end
        if (i_desc_valid && i_desc.admitted && (int'(i_desc.slot) == slot)) begin
          pend_r[slot]  <= 1'b1;
          ready_r[slot] <= 1'b0;
          free_r[slot]  <= 1'b0;
        end
      end
      if (start) begin
        run_r     <= 1'b1;
        started_r <= 1'b1;
      end else if (job_end) begin
        run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < EQ_SLOTS; slot++) begin
      if (i_desc_valid && i_desc.admitted && (int'(i_desc.slot) == slot)) begin
        seq_r[slot]   <= i_desc.seq;
        cfg_r[slot]   <= i_desc.cfg;
        first_r[slot] <= i_desc.t_first;
        acq_r[slot]   <= job_length(i_desc.cfg);
      end
    end
    if (start) begin
      end_r       <= i_now + EQ_TS_W'(acq_r[oldest]);
      run_first_r <= first_r[oldest];
      run_slot_r  <= oldest;
      last_seq_r  <= seq_r[oldest];
    end
  end

  logic [EQ_TS_W-1:0] end_age;

  assign end_age = i_now - run_first_r;

  // the oldest waiting job starts in the first idle cycle that meets its deadline
  a_job_start :
  assert property (@(posedge i_clk) !i_rst_n || (o_job_valid == start)
                   && (!start || ((o_job.slot == oldest) && (o_job.seq == seq_r[oldest])
                       && (o_job.cfg == cfg_r[oldest]))));

  a_job_deadline :
  assert property (@(posedge i_clk) !i_rst_n || !o_job_valid
                   || (pend_r[o_job.slot] && in_time[o_job.slot]));

  // started jobs in burst order
  a_job_order :
  assert property (@(posedge i_clk) !i_rst_n || !o_job_valid || !started_r
                   || (signed'(EQ_SEQ_W'(o_job.seq - last_seq_r)) > 0));

  // a job that misses its deadline is dropped and frees its slot two cycles later
  a_slot_free :
  assert property (@(posedge i_clk) !i_rst_n || (o_slot_free == free_r));

  // The oldest job's drop takes the cycle. Another slot's drop in the cycle the oldest job
  // starts is not ruled out, because the oldest job starts in the first cycle it can.
  a_no_start_on_drop :
  assert property (@(posedge i_clk) !i_rst_n || !(o_job_valid && drop[oldest]));

  // A running job keeps its slot until it ends, so one job at most waits for the engine, and the
  // choice between two waiting jobs is never made.
  a_one_waiting :
  assert property (@(posedge i_clk) !i_rst_n || (slot_waiting != '1));

  // the set is decided by x + ACQ, no later than the pop at c + EQ_DELAY_LIMIT
  a_decided_in_time :
  assert property (@(posedge i_clk) !i_rst_n || (o_job_end == job_end)
                   && (!job_end || (int'(end_age) <= EQ_DELAY_LIMIT)));

endmodule
