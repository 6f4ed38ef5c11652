module bcr_eq_sched_check
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int NOW_START = 0,
    parameter bit COVER_END = 0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [ EQ_TS_W-1:0] i_now,
    input logic                i_desc_valid,
    input eq_desc_t            i_desc,
    input logic                i_train_valid,
    input eq_train_t           i_train
);

  logic    [EQ_SLOTS-1:0] slot_free;
  logic                   job_valid;
  eq_job_t                job;
  logic                   job_end;

  bcr_eq_sched u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (i_now),
      .o_slot_free  (slot_free),
      .i_desc_valid (i_desc_valid),
      .i_desc       (i_desc),
      .i_train_valid(i_train_valid),
      .i_train      (i_train),
      .o_job_valid  (job_valid),
      .o_job        (job),
      .o_job_end    (job_end)
  );

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // bursts as the input unit sends them: a time base from NOW_START, descriptors two
  // cycles after the first beat, 3 cycles apart or more, numbered in order, admitted
  // into the lower slot that was free in the cycle before, and one training report per
  // burst, after its descriptor and no later than the next one
  localparam int DESC_AGE = 2;

  logic                 run_r;
  logic [  EQ_TS_W-1:0] now_r;
  logic [          1:0] since_r;
  logic [ EQ_SEQ_W-1:0] seq_r;
  logic [EQ_SLOTS-1:0]  free_prev_r;
  logic                 owed_r;
  logic [ EQ_SEQ_W-1:0] owed_seq_r;
  logic                 owed_admit_r;
  logic [EQ_SLOT_W-1:0] owed_slot_r;

  always_ff @(posedge i_clk) begin
    now_r       <= i_now;
    free_prev_r <= slot_free;
    if (!i_rst_n) begin
      free_prev_r <= '1;
      run_r       <= 1'b0;
      since_r     <= 2'(START_SPACING);
      seq_r       <= '0;
      owed_r      <= 1'b0;
    end else begin
      run_r <= 1'b1;
      if (i_desc_valid) begin
        since_r <= 2'd1;
        seq_r   <= seq_r + 1'b1;
      end else if (since_r != 2'(START_SPACING)) begin
        since_r <= since_r + 1'b1;
      end
      if (i_desc_valid) begin
        owed_r       <= 1'b1;
        owed_seq_r   <= i_desc.seq;
        owed_admit_r <= i_desc.admitted;
        owed_slot_r  <= i_desc.slot;
      end else if (i_train_valid) begin
        owed_r <= 1'b0;
      end
    end
  end

  logic cfg_ok;

  assign cfg_ok = ((i_desc.cfg.t & T_W'(T_STEP - 1)) == '0) && (i_desc.cfg.t >= T_W'(T_MIN))
               && (i_desc.cfg.t <= T_W'(T_MAX)) && (i_desc.cfg.m >= EQ_M_W'(1))
               && (i_desc.cfg.m <= EQ_M_W'(EQ_M_MAX));

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (i_now == (run_r ? now_r + 1'b1 : EQ_TS_W'(NOW_START)));
      if (i_desc_valid) begin
        assume (since_r == 2'(START_SPACING));
        assume (i_desc.t_first == i_now - EQ_TS_W'(DESC_AGE));
        assume (i_desc.seq == seq_r);
        assume (cfg_ok);
        assume (i_desc.admitted == (free_prev_r != '0));
        assume (!i_desc.admitted || (i_desc.slot == (free_prev_r[0] ? 1'b0 : 1'b1)));
        assume (!owed_r || i_train_valid);
      end
      if (i_train_valid) begin
        assume (owed_r && (i_train.seq == owed_seq_r));
        assume (!owed_admit_r || (i_train.slot == owed_slot_r));
        assume (!i_train.short_train || i_train.short_len);
      end
    end
  end

  // reachability
  c_job_and_waiting :
  cover property (@(posedge i_clk) started_r && i_rst_n && u_dut.run_r
                  && (u_dut.pending_r & u_dut.eligible_r) != '0);
  c_drop :
  cover property (@(posedge i_clk) started_r && i_rst_n && (u_dut.dropped_r != '0));

  // jobs end within the bound of the short tasks only
  if (COVER_END) begin : g_cover_end
    c_job_end :
    cover property (@(posedge i_clk) started_r && i_rst_n && job_end);
    c_end_and_start :
    cover property (@(posedge i_clk) started_r && i_rst_n && job_end && job_valid);
  end

  logic [1:0] dropped_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_hist_r <= '0;
    end else begin
      dropped_hist_r <= {dropped_hist_r[0], u_dut.dropped_r[1]};
    end
  end

  // first beat one cycle after the drop, descriptor two cycles after that
  c_slot_after_drop :
  cover property (@(posedge i_clk) started_r && i_rst_n && dropped_hist_r[1] && i_desc_valid
                  && i_desc.admitted && (i_desc.slot == 1'b1));

endmodule
