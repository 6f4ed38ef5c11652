module tb_eq_measure
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input int                  i_cycle,
    input int                  i_cycles,
    input logic                i_job_start,
    input logic [EQ_SEQ_W-1:0] i_job_seq,
    input logic                i_job_end,
    input logic                i_push,
    input logic [EQ_SEQ_W-1:0] i_push_seq,
    input logic                i_rec_valid,
    input eq_record_t          i_rec
);

  localparam int GROUPS_MAX = 8;
  localparam int KINDS = 3;
  localparam int REASONS = 4;

  // the set is in the solved-set buffer from the cycle after its push
  localparam int PUSH_TO_DECISION = 1;

  // a decision this far from its model cycle is reported as missing
  localparam int MATCH_WINDOW = 64;

  typedef struct {
    string name;
    int t;
    int m;
    int acq;
    int spec;
    bit bound;
    bit spec_check;
    bit rate;
    bit load;
    bit stored;
    int bursts;
    int records;
    int seen[KINDS][REASONS];
    int decisions;
    int idle;
    int idle_sum;
    int idle_worst;
    int idle_best;
    int first;
    int last;
    int gap_min;
    int end_sum;
    int end_worst;
  } group_t;

  typedef struct {
    int seq;
    int group;
    int kind;
    int reason;
  } burst_t;

  typedef struct {
    int cycle;
    int seq;
    int group;
    int train_last;
    bit idle;
    bit pushed;
    bit ended;
  } decide_t;

  bit active = 0;
  string name;
  int decide_max = -1;
  int delay_max = -1;
  int stored_min = -1;
  group_t groups[$];
  burst_t bursts[$];
  decide_t decides[$];
  int rec_next = 0;
  bit finished;
  int running = -1;

  function automatic void setup_fail(input string msg);
    $display("FAIL %s %s", name, msg);
    $fatal(1, "measurement setup failed");
  endfunction

  function automatic int group_index(input string group, input int line_no);
    foreach (groups[i]) begin
      if (groups[i].name == group) return i;
    end
    setup_fail($sformatf("exp_measure.txt line %0d: group %s not declared", line_no, group));
    return 0;
  endfunction

  function automatic bit has_word(input string list, input string word);
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list.getc(i) == ",") begin
        if (list.substr(start, i - 1) == word) return 1;
        start = i + 1;
      end
    end
    return 0;
  endfunction

  function automatic void read_file(input string file);
    int fd;
    int line_no;
    int fields;
    string line;
    string kind;
    string group;
    string checks;
    group_t g;
    burst_t b;
    decide_t d;
    int idle;
    fd = $fopen(file, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s", file));
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      kind = "";
      void'($sscanf(line, "%s", kind));
      if (kind == "group") begin
        fields = $sscanf(line, "group %s %d %d %d %d %s", group, g.t, g.m, g.acq, g.spec, checks);
        if (fields != 6 || groups.size() == GROUPS_MAX) begin
          setup_fail($sformatf("exp_measure.txt line %0d cannot be read", line_no));
        end
        g = '{name: group, t: g.t, m: g.m, acq: g.acq, spec: g.spec, bound: has_word(checks, "bound"),
              spec_check: has_word(checks, "spec"), rate: has_word(checks, "rate"),
              load: has_word(checks, "load"),
              stored: has_word(checks, "stored"), idle_best: 1 << 30, gap_min: 1 << 30,
              first: -1, last: -1, default: 0};
        groups.push_back(g);
      end else if (kind == "burst") begin
        fields = $sscanf(line, "burst %d %s %d %d", b.seq, group, b.kind, b.reason);
        if (fields != 4 || b.kind >= KINDS || b.reason >= REASONS) begin
          setup_fail($sformatf("exp_measure.txt line %0d cannot be read", line_no));
        end
        b.group = group_index(group, line_no);
        groups[b.group].bursts++;
        bursts.push_back(b);
      end else if (kind == "decide") begin
        fields = $sscanf(line, "decide %d %d %s %d %d", d.cycle, d.seq, group, d.train_last, idle);
        if (fields != 5 || (decides.size() > 0 && d.cycle <= decides[$].cycle)) begin
          setup_fail($sformatf("exp_measure.txt line %0d cannot be read or out of order",
                               line_no));
        end
        d.group = group_index(group, line_no);
        d.idle = idle != 0;
        d.pushed = 0;
        d.ended = 0;
        decides.push_back(d);
      end else if (kind != "") begin
        setup_fail($sformatf("exp_measure.txt line %0d cannot be read", line_no));
      end
    end
    $fclose(fd);
    if (groups.size() == 0 || bursts.size() == 0) setup_fail("exp_measure.txt has no bursts");
  endfunction

  function automatic int find_decide(input int cycle, input int seq, input bit ended);
    foreach (decides[i]) begin
      if ((ended ? !decides[i].ended : !decides[i].pushed) && decides[i].seq == seq
          && decides[i].cycle >= cycle - MATCH_WINDOW && decides[i].cycle <= cycle + MATCH_WINDOW) begin
        return i;
      end
    end
    return -1;
  endfunction

  // set pushed to the solved-set buffer
  function automatic void pushed(input int cycle, input int seq);
    int found;
    int k;
    int latency;
    found = find_decide(cycle, seq, 0);
    tb_eq_pkg::count();
    if (found < 0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: set of seq %0d in the buffer, the model runs no such job",
                                 cycle, seq));
      return;
    end
    decides[found].pushed = 1;
    k = decides[found].group;
    if (cycle <= decides[found].cycle - groups[k].acq || cycle > decides[found].cycle) begin
      tb_eq_pkg::error($sformatf("cycle %0d: set of seq %0d in the buffer, outside its job from cycle %0d to %0d",
                                 cycle, seq, decides[found].cycle - groups[k].acq,
                                 decides[found].cycle));
    end
    if (groups[k].last >= 0) begin
      if (cycle - groups[k].last < groups[k].gap_min) groups[k].gap_min = cycle - groups[k].last;
      if (cycle - groups[k].last < groups[k].acq) begin
        tb_eq_pkg::error($sformatf("cycle %0d: %s sets %0d cycles apart, ACQ is %0d", cycle,
                                   groups[k].name, cycle - groups[k].last, groups[k].acq));
      end
    end else begin
      groups[k].first = cycle;
    end
    groups[k].last = cycle;
    groups[k].decisions++;
    if (!decides[found].idle) return;
    latency = cycle - decides[found].train_last;
    groups[k].idle++;
    groups[k].idle_sum += latency;
    if (latency > groups[k].idle_worst) groups[k].idle_worst = latency;
    if (latency < groups[k].idle_best) groups[k].idle_best = latency;
    if (groups[k].bound && latency > decide_max) begin
      tb_eq_pkg::error($sformatf("cycle %0d: set of seq %0d in the buffer %0d cycles after its training, target at most %0d",
                                 cycle, seq, latency, decide_max));
    end
  endfunction

  // job end, when the engine frees and the set must be in the buffer
  function automatic void ended(input int cycle, input int seq);
    int found;
    int k;
    int latency;
    found = find_decide(cycle, seq, 1);
    tb_eq_pkg::count();
    if (found < 0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: job of seq %0d ends, the model runs no such job",
                                 cycle, seq));
      return;
    end
    decides[found].ended = 1;
    k = decides[found].group;
    if (!decides[found].pushed) begin
      tb_eq_pkg::error($sformatf("cycle %0d: job of seq %0d ends before its set is in the buffer",
                                 cycle, seq));
    end
    if (cycle != decides[found].cycle) begin
      tb_eq_pkg::error($sformatf("cycle %0d: job of seq %0d ends, the model ends it in cycle %0d",
                                 cycle, seq, decides[found].cycle));
    end
    if (!decides[found].idle) return;
    latency = cycle - decides[found].train_last;
    groups[k].end_worst = latency > groups[k].end_worst ? latency : groups[k].end_worst;
    groups[k].end_sum += latency;
    if (groups[k].spec_check && latency != groups[k].spec) begin
      tb_eq_pkg::error($sformatf("cycle %0d: job of seq %0d ends %0d cycles after its training, the specification gives %0d",
                                 cycle, seq, latency, groups[k].spec));
    end
    if (groups[k].bound && latency > decide_max) begin
      tb_eq_pkg::error($sformatf("cycle %0d: job of seq %0d ends %0d cycles after its training, target at most %0d",
                                 cycle, seq, latency, decide_max));
    end
  endfunction

  // records in burst order
  function automatic void record(input int cycle, input int seq, input int kind, input int reason);
    burst_t b;
    tb_eq_pkg::count();
    if (rec_next >= bursts.size()) begin
      tb_eq_pkg::error($sformatf("cycle %0d: record of seq %0d past the %0d bursts of exp_measure.txt",
                                 cycle, seq, bursts.size()));
      return;
    end
    b = bursts[rec_next];
    rec_next++;
    if (seq != b.seq || kind != b.kind || reason != b.reason) begin
      tb_eq_pkg::error($sformatf("cycle %0d: record seq %0d kind %0d reason %0d, the model gives seq %0d kind %0d reason %0d",
                                 cycle, seq, kind, reason, b.seq, b.kind, b.reason));
    end
    groups[b.group].records++;
    if (kind < KINDS) groups[b.group].seen[kind][reason]++;
  endfunction

  function automatic string rate_text(input int span, input int count);
    if (count < 2) return "no rate";
    return $sformatf("rate 1/%0.1f", real'(span) / real'(count - 1));
  endfunction

  function automatic void report();
    foreach (decides[i]) begin
      if (!decides[i].pushed || !decides[i].ended) begin
        tb_eq_pkg::error($sformatf("seq %0d: no set in the buffer or no job end, the model ends its job in cycle %0d",
                                   decides[i].seq, decides[i].cycle));
      end
    end
    tb_eq_pkg::count();
    if (rec_next != bursts.size()) begin
      tb_eq_pkg::error($sformatf("%0d records, the model gives %0d", rec_next, bursts.size()));
    end
    foreach (groups[k]) begin
      automatic group_t g = groups[k];
      $display("measure %s: T %0d M %0d ACQ %0d, %0d bursts, %0d records: new %0d, stored quality %0d, busy %0d (stored %0d, identity %0d)",
               g.name, g.t, g.m, g.acq, g.bursts, g.records, g.seen[SET_NEW][FB_NONE],
               g.seen[SET_STORED][FB_QUALITY], g.seen[SET_STORED][FB_BUSY] + g.seen[SET_IDENTITY][FB_BUSY],
               g.seen[SET_STORED][FB_BUSY], g.seen[SET_IDENTITY][FB_BUSY]);
      if (g.rate || g.load) begin
        $display("measure %s: %0d sets into the buffer from cycle %0d to %0d, %s, closest %0d cycles apart, against 1/ACQ = 1/%0d",
                 g.name, g.decisions, g.first, g.last, rate_text(g.last - g.first, g.decisions),
                 (g.decisions < 2) ? 0 : g.gap_min, g.acq);
      end
      if (g.idle > 0) begin
        $display("measure %s: %0d bursts found the engine idle, set in the buffer %0d to %0d cycles after the training's last beat, mean %0.2f",
                 g.name, g.idle, g.idle_best, g.idle_worst, real'(g.idle_sum) / real'(g.idle));
        $display("measure %s: job ends worst %0d, mean %0.2f cycles after the training's last beat, specification ELIGIBLE_LAT + ACQ = %0d",
                 g.name, g.end_worst, real'(g.end_sum) / real'(g.idle), g.spec);
      end
      if (g.bound || g.spec_check) begin
        tb_eq_pkg::count();
        if (g.idle == 0) tb_eq_pkg::error($sformatf("%s: no burst found the engine idle", g.name));
      end
      if (g.rate) begin
        tb_eq_pkg::count();
        if (g.decisions < 2 || g.last - g.first != (g.decisions - 1) * g.acq) begin
          tb_eq_pkg::error($sformatf("%s: %0d decisions in %0d cycles, not one every ACQ = %0d",
                                     g.name, g.decisions, g.last - g.first, g.acq));
        end
      end
      if (g.stored) begin
        tb_eq_pkg::count();
        $display("measure %s: %0d of %0d fell back to the stored set, target at least %0d", g.name,
                 g.seen[SET_STORED][FB_QUALITY], g.bursts, stored_min);
        if (g.seen[SET_STORED][FB_QUALITY] < stored_min) begin
          tb_eq_pkg::error($sformatf("%s: %0d of %0d fell back to the stored set, target at least %0d",
                                     g.name, g.seen[SET_STORED][FB_QUALITY], g.bursts, stored_min));
        end
      end
    end
  endfunction

  function automatic void setup();
    string build;
    if (!$value$plusargs("name=%s", name)) name = "unnamed";
    if (!$value$plusargs("build=%s", build)) setup_fail("no +build=<dir>");
    void'($value$plusargs("decide_max=%d", decide_max));
    void'($value$plusargs("delay_max=%d", delay_max));
    void'($value$plusargs("stored_min=%d", stored_min));
    read_file({build, "/exp_measure.txt"});
    foreach (groups[k]) begin
      if (groups[k].bound && decide_max < 0) setup_fail("group with a bound and no +decide_max");
      if (groups[k].stored && stored_min < 0) setup_fail("group with a count and no +stored_min");
    end
    $display("measure: %0d groups, %0d bursts, %0d decisions", groups.size(), bursts.size(),
             decides.size());
    if (delay_max >= 0) begin
      tb_eq_pkg::count();
      $display("measure: delay line EQ_DELAY_BEATS %0d beats, target at most %0d", EQ_DELAY_BEATS,
               delay_max);
      if (EQ_DELAY_BEATS > delay_max) begin
        tb_eq_pkg::error($sformatf("delay line of %0d beats, target at most %0d", EQ_DELAY_BEATS,
                                   delay_max));
      end
    end
    active = 1;
  endfunction

  initial begin
    if ($test$plusargs("measure")) setup();
  end

  // sampled at the falling edge, where the bench's cycle number is that of the values seen
  always @(negedge i_clk) begin
    if (active && !finished && i_cycle >= 0 && i_rst_n === 1'b1) begin
      if (i_push === 1'b1) pushed(i_cycle + PUSH_TO_DECISION, int'(i_push_seq));
      if (i_job_end === 1'b1) ended(i_cycle, running);
      if (i_job_start === 1'b1) running = int'(i_job_seq);
      if (i_rec_valid === 1'b1) begin
        record(i_cycle, int'(i_rec.seq), int'(i_rec.kind), int'(i_rec.reason));
      end
    end
    if (active && !finished && i_cycles > 0 && i_cycle == i_cycles - 1) begin
      finished <= 1'b1;
      report();
    end
  end

endmodule

bind tb tb_eq_measure u_measure (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cycle    (cycle),
    .i_cycles   (cycles),
    .i_job_start(u_dut.job_valid),
    .i_job_seq  (u_dut.job.seq),
    .i_job_end  (u_dut.u_solve.u_sched.o_job_end),
    .i_push     (u_dut.u_solve.u_table.i_res_valid),
    .i_push_seq (u_dut.u_solve.u_table.i_res.seq),
    .i_rec_valid(rec_valid),
    .i_rec      (rec[$bits(eq_record_t)-1:0])
);
