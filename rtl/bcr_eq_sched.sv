module bcr_eq_sched
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [EQ_TS_W-1:0] i_now,
    output logic [EQ_SLOTS-1:0] o_slot_free,

    // bursts from ingress
    input logic      i_desc_valid,
    input eq_desc_t  i_desc,
    input logic      i_train_valid,
    input eq_train_t i_train,

    // jobs
    output logic    o_job_valid,
    output eq_job_t o_job,
    output logic    o_job_end
);

  localparam int T_IDX_W = T_W - $clog2(T_STEP);
  localparam int ACQ_IDX_W = T_IDX_W + EQ_M_W;
  localparam int ACQ_ROWS = 1 << ACQ_IDX_W;

  // job length for each T and M, the longest one for settings the registers refuse
  function automatic logic [ACQ_ROWS*ACQ_W-1:0] acq_table();
    logic [ACQ_ROWS*ACQ_W-1:0] table_bits;
    int t;
    for (int t_idx = 0; t_idx < (1 << T_IDX_W); t_idx++) begin
      for (int m = 0; m < (1 << EQ_M_W); m++) begin
        t = t_idx * T_STEP;
        table_bits[((t_idx << EQ_M_W) + m)*ACQ_W+:ACQ_W] =
            (t >= T_MIN && t <= T_MAX && m >= 1 && m <= EQ_M_MAX)
            ? ACQ_W'(acq_cycles(t, m)) : ACQ_W'(ACQ_MAX);
      end
    end
    return table_bits;
  endfunction

  localparam logic [ACQ_ROWS*ACQ_W-1:0] ACQ_TABLE = acq_table();

  // slots
  logic [EQ_SLOTS-1:0] free_r;
  logic [EQ_SLOTS-1:0] pending_r;
  logic [EQ_SLOTS-1:0] eligible_r;
  logic [EQ_SLOTS-1:0] known_r;
  logic [EQ_SLOTS-1:0] fits_r;
  logic [EQ_SLOTS-1:0] dropped_r;
  logic [EQ_SLOT_W-1:0] older_r;
  logic [EQ_SEQ_W-1:0] seq_r[EQ_SLOTS];
  eq_cfg_t cfg_r[EQ_SLOTS];
  logic [EQ_TS_W-1:0] t_first_r[EQ_SLOTS];
  logic [ACQ_W-1:0] acq_r[EQ_SLOTS];
  logic [EQ_TS_W-1:0] slack_r[EQ_SLOTS];

  // table lookup, the cycle after the descriptor
  logic lookup_r;
  logic [EQ_SLOT_W-1:0] lookup_slot_r;
  logic [ACQ_IDX_W-1:0] lookup_idx_r;
  logic [ACQ_W-1:0] lookup_acq;

  assign lookup_acq = ACQ_TABLE[lookup_idx_r*ACQ_W+:ACQ_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r <= 1'b0;
    end else begin
      lookup_r <= i_desc_valid && i_desc.admitted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_desc_valid) begin
      lookup_slot_r <= i_desc.slot;
      lookup_idx_r  <= {T_IDX_W'(i_desc.cfg.t >> $clog2(T_STEP)), i_desc.cfg.m};
    end
  end

  // engine
  logic [ACQ_W-1:0] count_r;
  logic run_r;
  logic [EQ_SLOT_W-1:0] run_slot_r;
  logic engine_idle;
  logic job_end;
  logic [EQ_SLOT_W-1:0] head;
  logic start;
  logic [EQ_SLOTS-1:0] drop;
  logic [EQ_SLOTS-1:0] fits_next;
  logic train_hit;

  // a training report of a burst that was not admitted carries only its length
  assign train_hit = i_train_valid && pending_r[i_train.slot]
      && (seq_r[i_train.slot] == i_train.seq);

  assign engine_idle = count_r == '0;
  assign job_end = run_r && engine_idle;

  // The oldest eligible job is the candidate. A younger job can go ahead of an older one that
  // is still training, which happens only when T changes between bursts. A candidate that is
  // dropped takes the cycle, so nothing starts in it.
  logic [EQ_SLOTS-1:0] waiting;

  // The deadline reads as met until the job length is looked up, four cycles after the first
  // beat. No job can miss it that early, as g_bad_margin checks.
  always_comb begin
    for (int slot = 0; slot < EQ_SLOTS; slot++) begin
      waiting[slot] = pending_r[slot] && eligible_r[slot];
      drop[slot] = waiting[slot] && !fits_r[slot];
      fits_next[slot] = !known_r[slot]
          || (EQ_TS_W'(i_now - t_first_r[slot] + 1'b1) <= slack_r[slot]);
    end
    head = older_r;
    if (!waiting[older_r]) begin
      head = ~older_r;
    end
  end

  assign start = waiting[head] && fits_r[head] && engine_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      run_r <= 1'b0;
    end else if (start) begin
      count_r <= acq_r[head] - 1'b1;
      run_r <= 1'b1;
    end else begin
      if (!engine_idle) begin
        count_r <= count_r - 1'b1;
      end
      if (job_end) begin
        run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      run_slot_r <= head;
    end
  end

  // slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
      pending_r <= '0;
      eligible_r <= '0;
      known_r <= '0;
      fits_r <= '1;
      dropped_r <= '0;
      older_r <= '0;
    end else begin
      for (int slot = 0; slot < EQ_SLOTS; slot++) begin
        fits_r[slot] <= fits_next[slot];
        dropped_r[slot] <= drop[slot];
        if (lookup_r && (int'(lookup_slot_r) == slot)) begin
          known_r[slot] <= 1'b1;
        end
        if (dropped_r[slot] || (job_end && (int'(run_slot_r) == slot))) begin
          free_r[slot] <= 1'b1;
        end
        if ((start && (int'(head) == slot)) || drop[slot]) begin
          pending_r[slot] <= 1'b0;
        end
        if (train_hit && (int'(i_train.slot) == slot)) begin
          if (i_train.short_train) begin
            pending_r[slot] <= 1'b0;
            free_r[slot] <= 1'b1;
          end else begin
            eligible_r[slot] <= 1'b1;
          end
        end
        if (i_desc_valid && i_desc.admitted && (int'(i_desc.slot) == slot)) begin
          free_r[slot] <= 1'b0;
          pending_r[slot] <= 1'b1;
          eligible_r[slot] <= 1'b0;
          known_r[slot] <= 1'b0;
          fits_r[slot] <= 1'b1;
        end
      end
      if (i_desc_valid && i_desc.admitted) begin
        older_r <= ~i_desc.slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < EQ_SLOTS; slot++) begin
      if (i_desc_valid && i_desc.admitted && (int'(i_desc.slot) == slot)) begin
        seq_r[slot] <= i_desc.seq;
        cfg_r[slot] <= i_desc.cfg;
        t_first_r[slot] <= i_desc.t_first;
      end
      if (lookup_r && (int'(lookup_slot_r) == slot)) begin
        acq_r[slot]   <= lookup_acq;
        slack_r[slot] <= EQ_TS_W'(EQ_DELAY_LIMIT - int'(lookup_acq));
      end
    end
  end

  assign o_slot_free = free_r;
  assign o_job_valid = start;
  assign o_job.slot = head;
  assign o_job.seq = seq_r[head];
  assign o_job.cfg = cfg_r[head];
  assign o_job_end = job_end;

  logic unused_ok;
  assign unused_ok = &{1'b0, i_desc.src};

  // checks
  if (EQ_DELAY_LIMIT - ACQ_MAX < 5) begin : g_bad_margin
    $error("bcr_eq_sched: a job could miss its deadline before its length is known");
  end
  if (EQ_SLOTS != 2) begin : g_bad_slots
    $error("bcr_eq_sched: the job order is kept for two slots only");
  end

  logic [EQ_SEQ_W-1:0] desc_seq_r;
  logic [EQ_SLOTS-1:0] free_prev_r;
  logic [EQ_TS_W-1:0] head_age;

  assign head_age = i_now - t_first_r[head];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_seq_r <= '0;
    end else begin
      if (i_desc_valid) begin
        desc_seq_r <= i_desc.seq + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    free_prev_r <= free_r;
  end

  property p_desc_order;
    @(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> i_desc.seq == desc_seq_r;
  endproperty

  // ingress saw the slot free in the cycle before the descriptor
  property p_admit_free;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && i_desc.admitted |-> free_prev_r[i_desc.slot] && !pending_r[i_desc.slot];
  endproperty

  property p_train_once;
    @(posedge i_clk) disable iff (!i_rst_n)
    train_hit |-> !eligible_r[i_train.slot] && (!i_train.short_train || i_train.short_len);
  endproperty

  property p_one_job;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> engine_idle && known_r[head];
  endproperty

  property p_job_deadline;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_job_valid |-> int'(head_age) + int'(acq_r[head]) <= EQ_DELAY_LIMIT;
  endproperty

  property p_pending_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    pending_r == '1 |-> signed'(EQ_SEQ_W'(seq_r[~older_r] - seq_r[older_r])) > 0;
  endproperty

  property p_slot_states;
    @(posedge i_clk) disable iff (!i_rst_n)
    (free_r & pending_r) == '0 && (!run_r || !free_r[run_slot_r]);
  endproperty

  a_desc_order :
  assert property (p_desc_order);
  a_admit_free :
  assert property (p_admit_free);
  a_train_once :
  assert property (p_train_once);
  a_one_job :
  assert property (p_one_job);
  a_job_deadline :
  assert property (p_job_deadline);
  a_pending_order :
  assert property (p_pending_order);
  a_slot_states :
  assert property (p_slot_states);

endmodule
