module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int JOB_CYCLES_MAX = 4 * (TB_MAX * (PASSES_EQ_MAX + P_SWEEPS + R_SWEEPS) + FOE_LAT) + 200;

  typedef struct {
    sweep_kind_e kind;
    int          sweep;
    int          beat;
    bit          first;
    bit          last;
  } read_t;

  typedef struct {
    int      cycle;
    int      slot;
    int      beat;
    rd_tag_t tag;
  } pending_t;

  logic                       clk;
  logic                       rst_n;
  logic                       job_valid;
  eq_job_t                    job;
  logic                       rd_en;
  logic      [ EQ_SLOT_W-1:0] rd_slot;
  logic      [BEAT_IDX_W-1:0] rd_beat;
  rd_tag_t                    rd_tag;
  logic                       rd_valid;
  beat_t                      rd_data;
  ref_beat_t                  rd_ref;
  rd_tag_t                    rd_tag_back;
  logic                       w_valid;
  logic      [     EST_W-1:0] w;
  logic                       r_valid;
  r_set_t                     r_set;
  logic                       p_valid;
  p_set_t                     p_set;
  logic      [      ET_W-1:0] et;

  bcr_eq_cov u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_job_valid(job_valid),
      .i_job      (job),
      .o_rd_en    (rd_en),
      .o_rd_slot  (rd_slot),
      .o_rd_beat  (rd_beat),
      .o_rd_tag   (rd_tag),
      .i_rd_valid (rd_valid),
      .i_rd_data  (rd_data),
      .i_rd_ref   (rd_ref),
      .i_rd_tag   (rd_tag_back),
      .i_w_valid  (w_valid),
      .i_w        (w),
      .o_r_valid  (r_valid),
      .o_r        (r_set),
      .o_p_valid  (p_valid),
      .o_p        (p_set),
      .o_et       (et)
  );

  // test state
  string                 name;
  string                 build;
  int                    fd;
  int                    jobs;
  int                    jobs_done;
  int                    checks;
  int                    errors;
  int                    now;
  int                    watchdog;

  // store, both slots
  beat_t                 store_data   [EQ_SLOTS] [TB_MAX];
  ref_beat_t             store_ref    [EQ_SLOTS] [TB_MAX];
  pending_t              pending      [       $];

  // current job
  bit                    running;
  int                    start_cycle;
  int                    w_cycle;
  int                    job_t_len;
  int                    job_m;
  int                    job_amp;
  int                    job_slot;
  int                    job_seq;
  logic      [EST_W-1:0] job_w;
  int                    job_w_at;
  int                    job_gap;
  int                    job_tb;
  int                    rf_sweeps;
  int                    r_bound;
  int                    p_bound;
  int                    r_seen;
  int                    p_seen;
  int                    p_reads_from;
  int                    first_p_read;
  int                    last_read;
  int                    next_start;
  read_t                 reads        [       $];
  longint                exp_r        [ R_CORRS];
  longint                exp_p        [ P_CORRS];
  longint                exp_et;

  // outputs at the last pulse, which they must hold
  bit                    r_held;
  bit                    p_held;
  r_set_t                r_last;
  p_set_t                p_last;
  logic      [ ET_W-1:0] et_last;

  `include "unit_checks.svh"

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("FAIL %s vector file ends early", name);
      $fatal(1);
    end
    return value;
  endfunction

  // next job from the vector file into the store slot it names
  task automatic load_job();
    logic [31:0] step;
    job_t_len = read_int();
    job_m     = read_int();
    job_amp   = read_int();
    job_slot  = read_int();
    job_seq   = read_int();
    if ($fscanf(fd, "%h", step) != 1) begin
      $display("FAIL %s vector file ends early", name);
      $fatal(1);
    end
    job_w    = step;
    job_w_at = read_int();
    job_gap  = read_int();
    job_tb   = job_t_len / LANES;
    for (int beat = 0; beat < job_tb; beat++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        store_data[job_slot][beat].x[lane].i = sym_t'(read_int());
        store_data[job_slot][beat].x[lane].q = sym_t'(read_int());
        store_data[job_slot][beat].y[lane].i = sym_t'(read_int());
        store_data[job_slot][beat].y[lane].q = sym_t'(read_int());
      end
      for (int lane = 0; lane < LANES; lane++) begin
        store_ref[job_slot][beat][lane] = ref_sym_t'(read_int());
      end
    end
    for (int index = 0; index < R_CORRS; index++) exp_r[index] = longint'(read_int());
    for (int index = 0; index < P_CORRS; index++) exp_p[index] = longint'(read_int());
    exp_et = longint'(read_int());
  endtask

  // expected reads: RF sweeps then K sweeps of P
  task automatic plan_reads();
    int passes;
    passes    = (job_m + 1) / 2;
    rf_sweeps = (passes > R_SWEEPS) ? passes : R_SWEEPS;
    reads.delete();
    for (int sweep = 0; sweep < rf_sweeps + P_SWEEPS; sweep++) begin
      for (int beat = 0; beat < job_tb; beat++) begin
        read_t item;
        item.kind  = (sweep < rf_sweeps) ? SWEEP_RF : SWEEP_P;
        item.sweep = (sweep < rf_sweeps) ? sweep : sweep - rf_sweeps;
        item.beat  = beat;
        item.first = beat == 0;
        item.last  = beat == job_tb - 1;
        reads.push_back(item);
      end
    end
    r_bound = start_cycle + job_tb * R_SWEEPS + R_LAT;
    p_bound = start_cycle + ((job_tb * R_SWEEPS > foe_cycles(job_tb * LANES, job_m)) ?
        job_tb * R_SWEEPS : foe_cycles(job_tb * LANES, job_m)) + job_tb * P_SWEEPS + P_LAT;
    p_reads_from = start_cycle + job_tb * rf_sweeps;
    if (p_reads_from < w_cycle) p_reads_from = w_cycle;
  endtask

  task automatic check_read();
    read_t item;
    if (!running || reads.size() == 0) begin
      fail("read outside a job or past its last sweep");
      return;
    end
    item = reads.pop_front();
    check(int'(rd_slot) == job_slot, $sformatf("read slot %0d, job slot %0d", rd_slot, job_slot));
    check(
        rd_tag.kind == item.kind && int'(rd_tag.sweep) == item.sweep
          && int'(rd_tag.beat) == item.beat && rd_tag.first == item.first
          && rd_tag.last == item.last && rd_beat == rd_tag.beat,
        $sformatf(
        "read kind %0d sweep %0d beat %0d first %0b last %0b (port beat %0d), expected %0d %0d %0d %0b %0b",
        rd_tag.kind,
        rd_tag.sweep,
        rd_tag.beat,
        rd_tag.first,
        rd_tag.last,
        rd_beat,
        item.kind,
        item.sweep,
        item.beat,
        item.first,
        item.last
        ));
    if (item.kind == SWEEP_RF) begin
      check(now == start_cycle + item.sweep * job_tb + item.beat, $sformatf(
            "RF read at cycle %0d, start %0d", now, start_cycle));
    end else begin
      if (item.sweep == 0 && item.first) first_p_read = now;
      check(now >= p_reads_from, $sformatf(
            "P read at %0d before the RF sweeps end and w (%0d)", now, p_reads_from));
    end
    pending.push_back('{cycle: now + RD_LAT, slot: int'(rd_slot), beat: int'(rd_beat),
                      tag: rd_tag});
    last_read = now;
  endtask

  task automatic check_r();
    r_seen++;
    check(running && r_seen == 1, "R pulse outside a job or twice");
    check(now <= r_bound, $sformatf("R pulse at %0d, bound %0d", now, r_bound));
    for (int index = 0; index < R_CORRS; index++) begin
      check(longint'(r_set[index]) == exp_r[index], $sformatf(
            "R[%0d] = %0d, model %0d", index, r_set[index], exp_r[index]));
    end
    r_last = r_set;
    r_held = 1'b1;
  endtask

  task automatic check_p();
    p_seen++;
    check(running && p_seen == 1 && r_seen == 1, "P pulse outside a job, twice or before R");
    check(now <= p_bound, $sformatf("P pulse at %0d, bound %0d", now, p_bound));
    check(now > w_cycle && reads.size() == 0, "P pulse before w or before the last read");
    for (int index = 0; index < P_CORRS; index++) begin
      check(longint'(p_set[index]) == exp_p[index], $sformatf(
            "P[%0d] = %0d, model %0d", index, p_set[index], exp_p[index]));
    end
    check(longint'(et) == exp_et, $sformatf("E_t = %0d, model %0d", et, exp_et));
    p_last  = p_set;
    et_last = et;
    p_held  = 1'b1;
  endtask

  task automatic end_job();
    running = 1'b0;
    jobs_done++;
    next_start = now + 1 + job_gap;
  endtask

  // one cycle: check the outputs of cycle now, then drive cycle now + 1
  task automatic step_cycle();
    @(posedge clk);
    if (rd_en) check_read();
    if (r_valid) check_r();
    else if (r_held) check(r_set == r_last, "R changed between pulses");
    if (p_valid) check_p();
    else if (p_held) check(p_set == p_last && et == et_last, "P or E_t changed between pulses");
    if (running && now > p_bound + 8) begin
      fail($sformatf("job %0d has no P pulse by cycle %0d", jobs_done, now));
      $display("FAIL %s timeout", name);
      $fatal(1);
    end
    if (p_valid && running) end_job();

    job_valid   <= 1'b0;
    w_valid     <= 1'b0;
    rd_valid    <= 1'b0;
    job         <= 'x;
    w           <= 'x;
    rd_data     <= 'x;
    rd_ref      <= 'x;
    rd_tag_back <= 'x;
    if (pending.size() != 0 && pending[0].cycle == now + 1) begin
      pending_t item;
      item = pending.pop_front();
      rd_valid    <= 1'b1;
      rd_data     <= store_data[item.slot][item.beat];
      rd_ref      <= store_ref[item.slot][item.beat];
      rd_tag_back <= item.tag;
    end
    if (!running && jobs_done < jobs && now + 1 == next_start) begin
      eq_job_t next;
      load_job();
      start_cycle = now + 1;
      w_cycle     = start_cycle + job_w_at;
      plan_reads();
      running         = 1'b1;
      r_seen          = 0;
      p_seen          = 0;
      next            = '0;
      next.slot       = EQ_SLOT_W'(job_slot);
      next.seq        = EQ_SEQ_W'(job_seq);
      next.cfg.t      = T_W'(job_t_len);
      next.cfg.m      = EQ_M_W'(job_m);
      next.cfg.amp    = AMP_W'(job_amp);
      next.cfg.lambda = LAMBDA_W'($urandom);
      next.cfg.thr    = EQ_THR_W'($urandom);
      next.cfg.bank   = 1'($urandom);
      job_valid <= 1'b1;
      job       <= next;
    end
    if (running && now + 1 == w_cycle) begin
      w_valid <= 1'b1;
      w       <= job_w;
    end
    now++;
    if (now > watchdog) begin
      $display("FAIL %s watchdog at cycle %0d", name, now);
      $fatal(1);
    end
  endtask

  initial begin
    int lanes;
    int ntaps;
    int r_count;
    int p_count;
    if (!$value$plusargs("name=%s", name)) name = "cov";
    if (!$value$plusargs("build=%s", build)) build = ".";
    checks    = 0;
    errors    = 0;
    now       = 0;
    jobs_done = 0;
    running   = 1'b0;
    r_held    = 1'b0;
    p_held    = 1'b0;
    w_cycle   = 0;
    fd        = $fopen({build, "/cov_vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s no vector file in %s", name, build);
      $fatal(1);
    end
    lanes   = read_int();
    ntaps   = read_int();
    r_count = read_int();
    p_count = read_int();
    jobs    = read_int();
    if (lanes != LANES || ntaps != NTAPS || r_count != R_CORRS || p_count != P_CORRS || jobs < 1) begin
      $display("FAIL %s vectors for %0d lanes and %0d taps", name, lanes, ntaps);
      $fatal(1);
    end
    watchdog   = 100 + jobs * JOB_CYCLES_MAX;
    next_start = 8;

    rst_n      = 1'b0;
    job_valid  = 1'b0;
    w_valid    = 1'b0;
    rd_valid   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    now = 4;
    while (jobs_done < jobs || pending.size() != 0) step_cycle();
    repeat (4) step_cycle();

    if (reads.size() != 0) fail($sformatf("%0d reads never issued", reads.size()));
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d jobs=%0d", name, checks, jobs_done);
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
