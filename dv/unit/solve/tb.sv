module tb;
  import bcr_pkg::*;

  localparam int MAX_BURSTS = 1024;
  localparam int MAX_OPS = 4096;
  localparam int LATENCY_MAX = 14;
  localparam int APB_WAIT_MAX = 64;
  localparam int WATCHDOG = 500000;

  localparam int END_DONE = 0;
  localparam int END_BUSY = 1;
  localparam int END_SHORT = 2;
  localparam int END_SHORT_STARTED = 3;
  localparam int END_NONE = 4;

  localparam int TAG_END = 0;
  localparam int TAG_BURST = 1;
  localparam int TAG_PASS = 2;
  localparam int TAG_APB = 3;
  localparam int TAG_CLEAR = 4;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  `include "job_nets.svh"
  `include "solve_dut.svh"

  // scenario from the vector file
  int nb;
  int b_src[MAX_BURSTS];
  int b_neff[MAX_BURSTS];
  int b_m[MAX_BURSTS];
  int b_thr[MAX_BURSTS];
  int b_admitted[MAX_BURSTS];
  int b_end[MAX_BURSTS];
  int b_gap[MAX_BURSTS];
  int b_desc_delay[MAX_BURSTS];
  int b_spacing[MAX_BURSTS];
  int b_apb_delay[MAX_BURSTS];
  logic [63:0] b_apb_value[MAX_BURSTS];
  int b_clear_delay[MAX_BURSTS];
  int b_estimated[MAX_BURSTS];
  int b_reliable[MAX_BURSTS];
  int b_reason[MAX_BURSTS];
  logic [63:0] b_est[MAX_BURSTS];
  int b_quality[MAX_BURSTS];
  logic [63:0] b_c0[MAX_BURSTS];
  int b_passes[MAX_BURSTS];
  logic [63:0] l_ar[MAX_BURSTS][PASSES_MAX];
  logic [63:0] l_ai[MAX_BURSTS][PASSES_MAX];
  logic [63:0] l_br[MAX_BURSTS][PASSES_MAX];
  logic [63:0] l_bi[MAX_BURSTS][PASSES_MAX];

  // table accesses: from the file, from collisions, and the final read-out
  int op_cycle[MAX_OPS];
  int op_kind[MAX_OPS];
  int op_we[MAX_OPS];
  int op_idx[MAX_OPS];
  logic [63:0] op_data[MAX_OPS];
  bit op_done[MAX_OPS];
  int ops;

  string name;
  string build;
  int checks;
  int failures;
  int cycle;

  task automatic fail(input string what);
    failures++;
    $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    $error("%s", what);
    if (failures > 10) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endtask

  task automatic load();
    int fd;
    int code;
    int tag;
    int m_max;
    int n_max;
    int b;
    int p;
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $fatal(1, "no vectors");
    end
    code = $fscanf(fd, "%d %d %d", m_max, n_max, nb);
    if (code != 3 || m_max != M_MAX || n_max != N_MAX || nb > MAX_BURSTS) begin
      $display("FAIL %s vectors for M_MAX %0d N_MAX %0d, build has %0d %0d", name, m_max, n_max,
               M_MAX, N_MAX);
      $fatal(1, "wrong vectors");
    end
    b   = -1;
    p   = 0;
    ops = 0;
    forever begin
      code = $fscanf(fd, "%d", tag);
      if (code != 1) begin
        $display("FAIL %s vector file ends without its end tag", name);
        $fatal(1, "bad vectors");
      end
      if (tag == TAG_END) begin
        break;
      end else if (tag == TAG_BURST) begin
        b++;
        p = 0;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %h %d %h %d",
            b_src[b],
            b_neff[b],
            b_m[b],
            b_thr[b],
            b_admitted[b],
            b_end[b],
            b_gap[b],
            b_desc_delay[b],
            b_spacing[b],
            b_apb_delay[b],
            b_apb_value[b],
            b_clear_delay[b],
            b_estimated[b],
            b_reliable[b],
            b_reason[b],
            b_est[b],
            b_quality[b],
            b_c0[b],
            b_passes[b]
        );
        if (code != 19) begin
          $display("FAIL %s burst %0d unreadable", name, b);
          $fatal(1, "bad vectors");
        end
      end else if (tag == TAG_PASS) begin
        code = $fscanf(fd, "%h %h %h %h", l_ar[b][p], l_ai[b][p], l_br[b][p], l_bi[b][p]);
        if (code != 4 || p >= PASSES_MAX) begin
          $display("FAIL %s pass %0d of burst %0d unreadable", name, p, b);
          $fatal(1, "bad vectors");
        end
        p++;
      end else if (tag == TAG_APB) begin
        code = $fscanf(fd, "%d %d %d %h", op_cycle[ops], op_we[ops], op_idx[ops], op_data[ops]);
        op_kind[ops] = TAG_APB;
        op_done[ops] = 1'b0;
        ops++;
      end else if (tag == TAG_CLEAR) begin
        code = $fscanf(fd, "%d", op_cycle[ops]);
        op_kind[ops] = TAG_CLEAR;
        op_we[ops] = 0;
        op_idx[ops] = 0;
        op_data[ops] = '0;
        op_done[ops] = 1'b0;
        ops++;
      end else begin
        $display("FAIL %s unknown tag %0d", name, tag);
        $fatal(1, "bad vectors");
      end
    end
    $fclose(fd);
    if (b + 1 != nb) begin
      $display("FAIL %s %0d bursts in the file, header says %0d", name, b + 1, nb);
      $fatal(1, "bad vectors");
    end
  endtask

  // times, in cycles
  int t0;
  int start_time[MAX_BURSTS];
  int desc_time[MAX_BURSTS];
  int lag_time[MAX_BURSTS];
  bit pushed[MAX_BURSTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // stimulus changes at the falling edge, with blocking assignments in one process per
  // signal group, so every simulator orders a pulse that ends and one that starts alike
  task automatic wait_until(input int when);
    while (cycle < when) begin
      @(negedge clk);
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
  endtask

  // descriptors in burst order
  task automatic run_ingress();
    for (int b = 0; b < nb; b++) begin
      wait_until(desc_time[b]);
      desc_valid = 1'b1;
      desc.seq = SEQ_W'(b);
      desc.src = SRC_W'(b_src[b]);
      desc.n_eff = N_W'(b_neff[b]);
      desc.cfg.n = N_W'(N_MAX);
      desc.cfg.m = M_W'(b_m[b]);
      desc.cfg.thr = THR_W'(b_thr[b]);
      desc.admitted = b_admitted[b] != 0;
      next_cycle();
      desc_valid = 1'b0;
    end
  endtask

  // table access requested by a burst, to meet its own write
  task automatic add_op(input int when, input int kind, input int we, input int idx,
                        input logic [63:0] data);
    if (ops >= MAX_OPS) begin
      fail("too many table accesses");
      return;
    end
    op_cycle[ops] = when;
    op_kind[ops] = kind;
    op_we[ops] = we;
    op_idx[ops] = idx;
    op_data[ops] = data;
    op_done[ops] = 1'b0;
    ops++;
  endtask

  task automatic send_end(input int b, input job_end_e status);
    end_valid = 1'b1;
    job_end.seq = SEQ_W'(b);
    job_end.status = status;
    next_cycle();
    end_valid = 1'b0;
  endtask

  task automatic send_pass(input int b, input int p);
    lag_valid = 1'b1;
    lag.seq = SEQ_W'(b);
    lag.pass = PASS_W'(p + 1);
    lag.lag_a.i = ACC_W'(l_ar[b][p]);
    lag.lag_a.q = ACC_W'(l_ai[b][p]);
    lag.lag_b.i = ACC_W'(l_br[b][p]);
    lag.lag_b.q = ACC_W'(l_bi[b][p]);
    lag.c0 = C0_W'(b_c0[b]);
    next_cycle();
    lag_valid = 1'b0;
  endtask

  task automatic start_job(input int b);
    while (!ctx_free) begin
      next_cycle();
    end
    job_valid = 1'b1;
    job.seq = SEQ_W'(b);
    job.m = M_W'(b_m[b]);
    next_cycle();
    job_valid = 1'b0;
  endtask

  // the correlator: one job at a time, ends in burst order, passes at least six cycles apart
  int last_pass;
  int end_free;
  int short_started;
  int ctx_busy_cycles;

  task automatic last_pass_and_end(input int b, input int p, input int when);
    wait_until(when);
    lag_time[b] = cycle;
    send_pass(b, p);
    send_end(b, JOB_DONE);
    if (b_apb_delay[b] >= 0) begin
      add_op(cycle + b_apb_delay[b] - 2, TAG_APB, 1, b_src[b], b_apb_value[b]);
    end
    if (b_clear_delay[b] >= 0) begin
      add_op(cycle + b_clear_delay[b] - 2, TAG_CLEAR, 0, 0, '0);
    end
  endtask

  // the last pair and the end go on while the next job starts
  task automatic fork_last(input int b, input int p, input int when);
    fork
      last_pass_and_end(b, p, when);
    join_none
  endtask

  task automatic run_xcorr();
    int idle_at;
    int when;
    idle_at   = 0;
    last_pass = -100;
    end_free  = 0;
    for (int b = 0; b < nb; b++) begin
      if (b_admitted[b] == 0) begin
        continue;
      end
      wait_until(start_time[b]);
      if (b_end[b] == END_DONE) begin
        wait_until(idle_at);
        start_job(b);
        when = cycle;
        for (int p = 0; p < b_passes[b]; p++) begin
          when = when + b_spacing[b];
          if (when < last_pass + SOLVE_PASS_MIN) begin
            when = last_pass + SOLVE_PASS_MIN;
          end
          last_pass = when;
          if (p + 1 < b_passes[b]) begin
            wait_until(when);
            send_pass(b, p);
          end else begin
            fork_last(b, p, when);
          end
        end
        // the correlator is free again four cycles before its last lag pair leaves, and the
        // next end waits until the forked end has been sent and taken down
        idle_at  = last_pass - 3;
        end_free = last_pass + 3;
      end else if (b_end[b] == END_SHORT_STARTED && ctx_free && cycle >= idle_at) begin
        short_started++;
        start_job(b);
        repeat (3) next_cycle();
        wait_until(end_free);
        send_end(b, JOB_SHORT);
        end_free = cycle;
      end else begin
        wait_until(end_free);
        send_end(b, (b_end[b] == END_BUSY) ? JOB_BUSY : JOB_SHORT);
        end_free = cycle;
      end
    end
  endtask

  // table accesses, one at a time, and clears
  int apb_waits_max;
  int apb_reads;
  int apb_writes;
  int clears;

  bit apb_stop;
  bit apb_idle;
  int first_open;

  task automatic run_apb(input bit final_pass);
    int pick;
    int started;
    forever begin
      while (first_open < ops && op_done[first_open]) begin
        first_open++;
      end
      pick = -1;
      for (int k = first_open; k < ops; k++) begin
        if (!op_done[k] && op_cycle[k] <= cycle && (pick < 0 || op_cycle[k] < op_cycle[pick])) begin
          pick = k;
        end
      end
      if (pick < 0) begin
        if (final_pass || apb_stop) begin
          apb_idle = 1'b1;
          return;
        end
        next_cycle();
        continue;
      end
      op_done[pick] = 1'b1;
      if (op_kind[pick] == TAG_CLEAR) begin
        tbl_clear = 1'b1;
        next_cycle();
        tbl_clear = 1'b0;
        clears++;
        continue;
      end
      tbl_req = 1'b1;
      tbl.we = op_we[pick] != 0;
      tbl.idx = SRC_W'(op_idx[pick]);
      tbl.wdata = op_data[pick][31:0];
      started = cycle;
      // the request stays up through the cycle of the acknowledge
      do begin
        next_cycle();
      end while (!tbl_ack);
      next_cycle();
      tbl_req = 1'b0;
      if (cycle - started > apb_waits_max) begin
        apb_waits_max = cycle - started;
      end
      check(cycle - started <= APB_WAIT_MAX, "table access starved");
      if (op_we[pick] != 0) begin
        apb_writes++;
      end else begin
        apb_reads++;
      end
    end
  endtask

  // result queue, popped at most every other cycle, and with +pop_delay=<n> not before n
  // cycles after the burst's start, as at the end of the delay line
  int pop_delay;
  int pops_issued;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_pop <= 1'b0;
      pops_issued <= 0;
    end else begin
      res_pop <= 1'b0;
      if (res_valid && !res_pop && (cycle % 5 != 0) && pops_issued < nb
          && cycle >= start_time[pops_issued] + pop_delay) begin
        res_pop <= 1'b1;
        pops_issued <= pops_issued + 1;
      end
    end
  end

  // source table model, one cycle behind: it holds the table as it stood two edges back
  bit model_valid[SRCS];
  logic [31:0] model_data[SRCS];
  bit clear_seen;
  bit req_seen;
  tbl_req_t tbl_seen;
  res_entry_t expected[MAX_BURSTS];
  int next_push;
  int next_pop;
  int latency_min;
  int latency_max;
  int latency_checked;
  int collisions;
  int clear_meets;
  int reasons[4];
  int no_stored;
  int depth_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_seen <= 1'b0;
      req_seen   <= 1'b0;
    end else begin
      int b;
      int hw_b;
      res_entry_t want;
      bit hw_write;

      // pushes, against the table as it stood in the cycle before the push
      hw_write = 1'b0;
      hw_b = 0;
      if (res_push) begin
        b = next_push;
        hw_b = b;
        check(int'(res_push_seq) == (b % (1 << SEQ_W)), $sformatf(
              "push of sequence %0d, burst %0d expected", res_push_seq, b));
        want.seq = SEQ_W'(b);
        want.res.est = b_est[b][31:0];
        want.res.quality = QUAL_W'(b_quality[b]);
        want.res.fallback = b_reliable[b] == 0;
        want.res.reason = fb_reason_e'(b_reason[b]);
        if (b_reliable[b] != 0) begin
          want.res.step = b_est[b][31:0];
          want.res.no_stored = 1'b0;
          hw_write = 1'b1;
        end else begin
          want.res.step = model_valid[b_src[b]] ? model_data[b_src[b]] : '0;
          want.res.no_stored = !model_valid[b_src[b]];
        end
        expected[b] = want;
        pushed[b]   = 1'b1;
        reasons[b_reason[b]]++;
        no_stored += int'(want.res.no_stored);
        check(ev_estimated == (b_estimated[b] != 0), $sformatf("estimated event, burst %0d", b));
        check(
            ev_fb_quality == (b_reason[b] == 1) && ev_fb_short == (b_reason[b] == 2)
              && ev_fb_busy == (b_reason[b] == 3),
            $sformatf("fallback events, burst %0d", b));
        check(ev_no_stored == want.res.no_stored, $sformatf("no-stored event, burst %0d", b));
        if (b_estimated[b] != 0 && desc_time[b] + 1 < lag_time[b]) begin
          latency_checked++;
          if (cycle - lag_time[b] < latency_min) latency_min = cycle - lag_time[b];
          if (cycle - lag_time[b] > latency_max) latency_max = cycle - lag_time[b];
          check(cycle - lag_time[b] <= LATENCY_MAX, $sformatf(
                "burst %0d pushed %0d cycles after its last lag pair", b, cycle - lag_time[b]));
        end
        if (hw_write && req_seen && tbl_seen.we && (int'(tbl_seen.idx) == b_src[b])) begin
          collisions++;
        end
        if (hw_write && clear_seen) begin
          clear_meets++;
        end
        next_push++;
      end else begin
        check(!(ev_estimated || ev_fb_quality || ev_fb_short || ev_fb_busy || ev_no_stored),
              "event without a push");
      end

      // reads, against the table as it stood in the cycle before the access
      if (tbl_ack) begin
        check(tbl_req, "acknowledge without a request");
        if (!tbl.we) begin
          check(tbl_rdata == (model_valid[tbl.idx] ? model_data[tbl.idx] : '0), $sformatf(
                "table read of entry %0d gave %h", tbl.idx, tbl_rdata));
        end
      end

      // updates of the cycle before: clear, then the write of that cycle
      if (clear_seen) begin
        for (int i = 0; i < SRCS; i++) begin
          model_valid[i] = 1'b0;
        end
      end
      if (tbl_ack && tbl.we) begin
        model_valid[tbl.idx] = 1'b1;
        model_data[tbl.idx]  = tbl.wdata;
      end
      if (hw_write) begin
        model_valid[b_src[hw_b]] = 1'b1;
        model_data[b_src[hw_b]]  = b_est[hw_b][31:0];
      end

      for (int i = 0; i < SRCS; i++) begin
        if (tbl_valid[i] != model_valid[i]) begin
          check(1'b0, $sformatf("valid bit %0d is %0d", i, tbl_valid[i]));
          break;
        end
      end
      checks++;

      if (!ctx_free) begin
        ctx_busy_cycles++;
      end

      clear_seen <= tbl_clear;
      req_seen   <= tbl_req && !tbl_ack;
      tbl_seen   <= tbl;

      if (next_push - next_pop > depth_max) begin
        depth_max = next_push - next_pop;
      end

      // pops
      if (res_pop) begin
        check(res_valid, "pop of an empty queue");
        b = next_pop;
        check(pushed[b], $sformatf("pop of burst %0d before its push", b));
        check(res == expected[b], $sformatf("burst %0d result %p, expected %p", b, res, expected[b]
              ));
        next_pop++;
      end

      if (cycle > WATCHDOG) begin
        $display("FAIL %s watchdog at cycle %0d, %0d of %0d results", name, cycle, next_push, nb);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "solve";
    end
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    if (!$value$plusargs("pop_delay=%d", pop_delay)) begin
      pop_delay = 0;
    end
    checks = 0;
    failures = 0;
    next_push = 0;
    next_pop = 0;
    latency_min = 1000;
    latency_max = 0;
    latency_checked = 0;
    collisions = 0;
    clear_meets = 0;
    no_stored = 0;
    apb_waits_max = 0;
    short_started = 0;
    depth_max = 0;
    ctx_busy_cycles = 0;
    apb_stop = 1'b0;
    apb_idle = 1'b0;
    first_open = 0;
    apb_reads = 0;
    apb_writes = 0;
    clears = 0;
    for (int i = 0; i < 4; i++) begin
      reasons[i] = 0;
    end
    for (int i = 0; i < SRCS; i++) begin
      model_valid[i] = 1'b0;
      model_data[i]  = '0;
    end
    rst_n = 1'b0;
    desc_valid = 1'b0;
    job_valid = 1'b0;
    lag_valid = 1'b0;
    end_valid = 1'b0;
    tbl_req = 1'b0;
    tbl_clear = 1'b0;
    desc = '0;
    job = '0;
    lag = '0;
    job_end = '0;
    tbl = '0;
    load();
    for (int b = 0; b < nb; b++) begin
      pushed[b]   = 1'b0;
      lag_time[b] = 0;
    end

    // start times from the gaps, descriptors in order after their delays
    t0 = 20;
    for (int b = 0; b < nb; b++) begin
      start_time[b] = ((b == 0) ? t0 : start_time[b-1]) + b_gap[b];
      desc_time[b]  = start_time[b] + b_desc_delay[b];
      if (b > 0 && desc_time[b] <= desc_time[b-1]) begin
        desc_time[b] = desc_time[b-1] + 1;
      end
    end
    for (int k = 0; k < ops; k++) begin
      op_cycle[k] = op_cycle[k] + t0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      run_ingress();
      run_xcorr();
      run_apb(1'b0);
    join_none

    while (next_pop < nb) begin
      @(posedge clk);
    end
    repeat (40) @(posedge clk);

    // read the whole table back
    for (int k = 0; k < ops; k++) begin
      op_done[k] = 1'b1;
    end
    apb_stop = 1'b1;
    while (!apb_idle) begin
      @(posedge clk);
    end
    @(posedge clk);
    for (int i = 0; i < SRCS; i++) begin
      add_op(cycle, TAG_APB, 0, i, '0);
    end
    run_apb(1'b1);
    repeat (4) @(posedge clk);

    for (int b = 0; b < nb; b++) begin
      check(pushed[b], $sformatf("burst %0d has no result", b));
    end
    if ($test$plusargs("collide")) begin
      check(collisions > 0, "no table write met a hardware write");
      check(clear_meets > 0, "no clear met a hardware write");
    end

    $display("solve %s: %0d bursts, reasons none %0d quality %0d short %0d busy %0d, no stored %0d",
             name, nb, reasons[0], reasons[1], reasons[2], reasons[3], no_stored);
    $display("solve %s: latency %0d to %0d cycles over %0d estimates", name, latency_min,
             latency_max, latency_checked);
    $display("solve %s: %0d table writes and %0d clears met a hardware write", name, collisions,
             clear_meets);
    $display("solve %s: %0d table reads, %0d writes, %0d clears, longest wait %0d cycles", name,
             apb_reads, apb_writes, clears, apb_waits_max);
    $display("solve %s: %0d short jobs after their start, %0d cycles without a free context", name,
             short_started, ctx_busy_cycles);
    $display("solve %s: up to %0d results queued", name, depth_max);
    if (failures == 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s %0d errors", name, failures);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
