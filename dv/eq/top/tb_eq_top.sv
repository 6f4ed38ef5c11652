// The gate-level simulation defines TB_DUT as the module that holds the netlist.
`ifndef TB_DUT
`define TB_DUT bcr_eq_top
`endif

module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
  import tb_common_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CYCLES_MAX = 1_000_000;
  localparam int APB_TAIL = 64;
  localparam int TBL_WAIT_MAX = 6;
  localparam int SYMBOL_REPORTS = 4;
  localparam int SYM_PAIR_W = 2 * SYM_W;
  localparam int REC_BITS = $bits(eq_record_t);
  localparam int IRQ_SETTLE = 4;
  localparam logic [11:0] ADDR_STATUS = 12'h020;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h024;
  localparam logic [11:0] ADDR_TBL_CMD = 12'h080;

  // ports
  logic clk = 0;
  logic rst_n = 0;
  logic s_tvalid = 0;
  logic [BEAT_W-1:0] s_tdata = '0;
  logic [TUSER_IN_W-1:0] s_tuser = '0;
  logic s_tlast = 0;
  logic m_tvalid;
  logic [BEAT_W-1:0] m_tdata;
  logic [TUSER_IN_W-1:0] m_tuser;
  logic m_tlast;
  logic rec_valid;
  logic [EQ_REC_W-1:0] rec;
  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  `TB_DUT u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_s_tvalid (s_tvalid),
      .i_s_tdata  (s_tdata),
      .i_s_tuser  (s_tuser),
      .i_s_tlast  (s_tlast),
      .o_m_tvalid (m_tvalid),
      .o_m_tdata  (m_tdata),
      .o_m_tuser  (m_tuser),
      .o_m_tlast  (m_tlast),
      .o_rec_valid(rec_valid),
      .o_rec      (rec),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (pprot),
      .o_pready   (pready),
      .o_prdata   (prdata),
      .o_pslverr  (pslverr),
      .o_irq      (irq)
  );

  tb_eq_port_checks u_port_checks (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_m_tvalid (m_tvalid),
      .o_m_tdata  (m_tdata),
      .o_m_tuser  (m_tuser),
      .o_m_tlast  (m_tlast),
      .o_rec_valid(rec_valid),
      .o_rec      (rec),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .o_pready   (pready),
      .o_prdata   (prdata),
      .o_pslverr  (pslverr),
      .o_irq      (irq)
  );

  always #1 clk = ~clk;

  // job starts inside the top
  logic job_valid;
  logic [EQ_SEQ_W-1:0] job_seq;
  assign job_valid = u_dut.job_valid;
  assign job_seq = u_dut.job.seq;

  string name;
  string build;
  int cycles;
  int cycle = -RESET_CYCLES;
  bit stopped = 0;

  // stimulus
  int stim_fd;
  int stim_line = 0;
  bit stim_done = 0;
  string stim_words[$];

  // expected beats, records, job starts and o_irq changes, each file one line ahead
  cycle_file out_file;
  cycle_file rec_file;
  cycle_file job_file;
  cycle_file irq_file;
  tb_eq_pkg::beat_want_t out_want;
  logic [EQ_REC_W-1:0] rec_value;
  int job_want;
  bit irq_next;
  int out_count = 0;
  int rec_count = 0;
  int job_count = 0;
  bit irq_level = 0;
  bit irq_wrong = 0;
  int irq_count = 0;

  // o_irq against STATUS and IRQ_EN, where exp_irq.txt does not list its cycles
  bit irq_exact = 0;
  logic [6:0] irq_enable = '0;
  int irq_enable_cycle = 0;
  int status_write_cycle = 0;
  int irq_rule_count = 0;

  // apb requester, table commands wait up to TBL_WAIT_MAX cycles
  apb_requester apb = new("apb.txt");
  int apb_count = 0;

  // output beats and records written out with +dump
  int dump_out_fd = 0;
  int dump_rec_fd = 0;

  // file reading
  function automatic void setup_fail(input string msg);
    vector_fail(name, msg);
  endfunction

  function automatic int open_read(input string file);
    return vector_open(name, build, file);
  endfunction

  function automatic void read_cycles();
    cycles = read_number(name, build, "cycles.txt", 1, CYCLES_MAX);
  endfunction

  function automatic void read_apb();
    tb_common_pkg::read_apb(name, build, "apb.txt", apb.ops);
    foreach (apb.ops[index]) begin
      if (apb.ops[index].cycle >= cycles) begin
        setup_fail($sformatf("apb.txt line %0d: cycle %0d past the run", apb.ops[index].line,
                             apb.ops[index].cycle));
      end
    end
    apb.table_first = ADDR_TBL_CMD;
    apb.table_last = ADDR_TBL_CMD;
    apb.table_wait = TBL_WAIT_MAX;
    apb.table_writes_only = 1;
    apb.wait_max = APB_TAIL;
  endfunction

  // each expected file is read one line ahead of the run
  function automatic void next_out();
    out_file.next(4);
    if (out_file.more && !tb_eq_pkg::read_out(out_file.words, out_want)) begin
      out_file.fail();
    end
  endfunction

  function automatic void next_rec();
    rec_file.next(2);
    if (rec_file.more && !tb_eq_pkg::read_rec(rec_file.words, rec_value)) begin
      rec_file.fail();
    end
  endfunction

  function automatic void next_job();
    job_file.next(2);
    if (!job_file.more) return;
    if (!is_dec(job_file.words[1])) begin
      job_file.fail();
    end
    job_want = job_file.words[1].atoi();
    if (job_want >= (1 << EQ_SEQ_W)) begin
      setup_fail($sformatf("exp_jobs.txt line %0d: seq %0d out of range", job_file.line, job_want));
    end
  endfunction

  function automatic void next_irq();
    irq_file.next(2);
    if (!irq_file.more) return;
    if (!is_bit(irq_file.words[1])) begin
      irq_file.fail();
    end
    irq_next = irq_file.words[1] == "1";
  endfunction

  // stimulus of the coming cycle
  function automatic void drive_stim();
    tb_eq_pkg::stim_t stim;
    if (cycle < 0) begin
      rst_n <= 1'b0;
      return;
    end
    if (!stim_done && (cycle >= cycles || !next_words(stim_fd, stim_line, stim_words))) begin
      stim_done = 1;
    end
    if (stim_done) begin
      rst_n <= 1'b1;
      s_tvalid <= 1'b0;
      s_tlast <= 1'b0;
      s_tuser <= '0;
      s_tdata <= '0;
      return;
    end
    if (!tb_eq_pkg::read_stim(stim_words, stim)) begin
      setup_fail($sformatf("stim.txt line %0d cannot be read", stim_line));
    end
    rst_n <= stim.rst_n;
    s_tvalid <= stim.valid;
    s_tlast <= stim.last;
    s_tuser <= stim.user;
    s_tdata <= stim.data;
  endfunction

  // output beats
  function automatic string sym_text(input logic [SYM_PAIR_W-1:0] sym);
    sym_t re;
    sym_t im;
    re = sym[SYM_W-1:0];
    im = sym[SYM_PAIR_W-1:SYM_W];
    return $sformatf("(%0d,%0d)", re, im);
  endfunction

  function automatic void compare_beat();
    string where;
    tuser_in_t got;
    tuser_in_t want;
    int diffs;
    where = $sformatf("cycle %0d exp_out.txt line %0d", cycle, out_file.line);
    got = tuser_in_t'(m_tuser);
    want = tuser_in_t'(out_want.user);
    if (m_tlast !== out_want.last || m_tuser !== out_want.user) begin
      tb_eq_pkg::error($sformatf(
                       "%s: tlast %b start %b src %0d lanes %0d, expected tlast %b start %b src %0d lanes %0d",
                       where, m_tlast, got.start, got.src, got.lanes, out_want.last, want.start,
                       want.src, want.lanes));
    end
    if (m_tdata !== out_want.data) begin
      diffs = 0;
      for (int i = 0; i < 2 * LANES; i++) begin
        logic [SYM_PAIR_W-1:0] got_sym;
        logic [SYM_PAIR_W-1:0] want_sym;
        got_sym  = m_tdata[i*SYM_PAIR_W+:SYM_PAIR_W];
        want_sym = out_want.data[i*SYM_PAIR_W+:SYM_PAIR_W];
        if (got_sym !== want_sym) begin
          if (diffs < SYMBOL_REPORTS) begin
            $display("  %s: %s lane %0d got %s expected %s", where, (i < LANES) ? "x" : "y",
                     i % LANES, sym_text(got_sym), sym_text(want_sym));
          end
          diffs++;
        end
      end
      tb_eq_pkg::error($sformatf("%s: tdata differs in %0d of %0d symbols", where, diffs,
                                 2 * LANES));
    end
  endfunction

  function automatic void check_out();
    bit due;
    due = out_file.more && out_file.cycle == cycle;
    if (due) begin
      tb_eq_pkg::count();
      out_count++;
      if (m_tvalid !== 1'b1) begin
        tb_eq_pkg::error($sformatf("cycle %0d exp_out.txt line %0d: no output beat", cycle,
                                   out_file.line));
      end else begin
        compare_beat();
      end
      next_out();
    end else if (m_tvalid !== 1'b0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: unexpected output beat (tvalid %b, start %b, tlast %b)",
                                 cycle, m_tvalid, m_tuser[0], m_tlast));
    end
  endfunction

  function automatic string rec_text(input logic [EQ_REC_W-1:0] value);
    eq_record_t fields;
    fields = eq_record_t'(value[REC_BITS-1:0]);
    return $sformatf("seq %0d src %0d reason %0d kind %0d quality 0x%04h step 0x%08h",
                     fields.seq, fields.src, fields.reason, fields.kind, fields.quality,
                     fields.step);
  endfunction

  function automatic void check_rec();
    if (rec_file.more && rec_file.cycle == cycle) begin
      tb_eq_pkg::count();
      rec_count++;
      if (rec_valid !== 1'b1 || rec !== rec_value) begin
        tb_eq_pkg::error($sformatf("cycle %0d exp_rec.txt line %0d: o_rec_valid %b record %s, expected %s",
                                   cycle, rec_file.line, rec_valid, rec_text(rec), rec_text(rec_value)));
      end
      next_rec();
    end else if (rec_valid !== 1'b0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: unexpected record %s", cycle, rec_text(rec)));
    end
  endfunction

  function automatic void check_job();
    if (job_file.more && job_file.cycle == cycle) begin
      tb_eq_pkg::count();
      job_count++;
      if (job_valid !== 1'b1 || job_seq !== EQ_SEQ_W'(job_want)) begin
        tb_eq_pkg::error($sformatf("cycle %0d exp_jobs.txt line %0d: job_valid %b seq %0d, expected a job of seq %0d",
                                   cycle, job_file.line, job_valid, job_seq, job_want));
      end
      next_job();
    end else if (job_valid !== 1'b0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: unexpected job start, seq %0d", cycle, job_seq));
    end
  endfunction

  function automatic void check_irq();
    if (!irq_exact) begin
      check_irq_rule();
      return;
    end
    if (irq_file.more && irq_file.cycle == cycle) begin
      tb_eq_pkg::count();
      irq_count++;
      irq_level = irq_next;
      next_irq();
    end
    // a wrong level is reported where it begins
    if (irq !== irq_level && !irq_wrong) begin
      tb_eq_pkg::error($sformatf("cycle %0d: o_irq %b, expected %b", cycle, irq, irq_level));
    end
    irq_wrong = irq !== irq_level;
  endfunction

  function automatic void check_irq_rule();
    if (!rst_n) begin
      irq_enable = '0;
      irq_enable_cycle = cycle;
      return;
    end
    if (irq_enable == '0 && cycle - irq_enable_cycle >= IRQ_SETTLE && irq !== 1'b0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: o_irq %b with IRQ_EN zero", cycle, irq));
    end
  endfunction

  // a STATUS read whose value the model knows, away from writes of STATUS and IRQ_EN
  function automatic void irq_at_status(input apb_op_t op);
    if (irq_exact || op.write || op.addr != ADDR_STATUS || op.rdata_any || pslverr !== 1'b0
        || cycle - irq_enable_cycle < IRQ_SETTLE || cycle - status_write_cycle < IRQ_SETTLE) begin
      return;
    end
    tb_eq_pkg::count();
    irq_rule_count++;
    if (irq !== |(prdata[6:0] & irq_enable)) begin
      tb_eq_pkg::error($sformatf("cycle %0d: o_irq %b with STATUS 0x%02h and IRQ_EN 0x%02h", cycle,
                                 irq, prdata[6:0], irq_enable));
    end
  endfunction

  // apb requester
  function automatic void apb_report();
    while (apb.errors.size() > 0) begin
      tb_eq_pkg::error(apb.errors.pop_front());
    end
    tb_eq_pkg::count(apb.checks);
    apb.checks = 0;
  endfunction

  function automatic void apb_sample();
    apb_op_t op;
    apb.sample(cycle, rst_n, pready, prdata, pslverr);
    apb_report();
    if (!apb.done) begin
      return;
    end
    op = apb.done_op;
    apb_count++;
    irq_at_status(op);
    if (op.write && !op.err && pslverr === 1'b0) begin
      if (op.addr == ADDR_IRQ_EN) begin
        irq_enable = op.data[6:0];
        irq_enable_cycle = cycle;
      end else if (op.addr == ADDR_STATUS) begin
        status_write_cycle = cycle;
      end
    end
  endfunction

  function automatic void apb_drive();
    apb_req_t req;
    req = apb.drive(cycle, rst_n, 1'b0);
    apb_report();
    psel <= req.psel;
    penable <= req.penable;
    pwrite <= req.pwrite;
    paddr <= req.paddr;
    pwdata <= req.pwdata;
    pstrb <= req.pstrb;
    pprot <= req.pprot;
  endfunction

  function automatic void dump_outputs();
    if (dump_out_fd != 0 && m_tvalid !== 1'b0) begin
      $fwrite(dump_out_fd, "%0d %b %h %h\n", cycle, m_tlast, m_tuser, m_tdata);
    end
    if (dump_rec_fd != 0 && rec_valid !== 1'b0) begin
      $fwrite(dump_rec_fd, "%0d %h\n", cycle, rec);
    end
  endfunction

  // one clock edge: check the cycle that ends, then drive the next one
  function automatic void edge_work();
    if (cycle >= 0) begin
      dump_outputs();
      check_out();
      check_rec();
      check_job();
      check_irq();
      apb_sample();
    end
    cycle++;
    drive_stim();
    apb_drive();
  endfunction

  function automatic void leftovers();
    if (out_file.more) begin
      tb_eq_pkg::error($sformatf("exp_out.txt line %0d (cycle %0d) never reached", out_file.line,
                                 out_file.cycle));
    end
    if (rec_file.more) begin
      tb_eq_pkg::error($sformatf("exp_rec.txt line %0d (cycle %0d) never reached", rec_file.line,
                                 rec_file.cycle));
    end
    if (job_file.more) begin
      tb_eq_pkg::error($sformatf("exp_jobs.txt line %0d (cycle %0d) never reached", job_file.line,
                                 job_file.cycle));
    end
    if (irq_file.more) begin
      tb_eq_pkg::error($sformatf("exp_irq.txt line %0d (cycle %0d) never reached", irq_file.line,
                                 irq_file.cycle));
    end
    if (apb.left() > 0) begin
      tb_eq_pkg::error($sformatf("%0d apb accesses left, the first %s", apb.left(),
                                 apb.text(apb.ops[apb.next])));
    end
    if (!stim_done && next_words(stim_fd, stim_line, stim_words)) begin
      tb_eq_pkg::error($sformatf("stim.txt line %0d past the run of %0d cycles", stim_line,
                                 cycles));
    end
  endfunction

  // The run ends after the cycles of cycles.txt, or later while an access still waits. The
  // watchdog stops a run that goes on past that.
  initial begin : watchdog
    int limit;
    wait (cycles > 0);
    limit = cycles + APB_TAIL + 1;
    repeat (RESET_CYCLES + limit) @(posedge clk);
    $display("FAIL %s watchdog: %0d cycles without an end", name, limit);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "unnamed";
    end
    tb_eq_pkg::test_name = name;
    if (!$value$plusargs("build=%s", build)) begin
      setup_fail("no +build=<dir>");
    end
    void'($value$plusargs("max_errors=%d", tb_eq_pkg::max_errors));
    irq_exact = $test$plusargs("irq_exact");
    if ($test$plusargs("dump")) begin
      dump_out_fd = $fopen({build, "/out_dump.txt"}, "w");
      dump_rec_fd = $fopen({build, "/rec_dump.txt"}, "w");
      if (dump_out_fd == 0 || dump_rec_fd == 0) begin
        setup_fail($sformatf("cannot write the dump files in %s", build));
      end
    end

    cycles = 0;
    read_cycles();
    read_apb();
    stim_fd = open_read("stim.txt");
    out_file = new(name, build, "exp_out.txt");
    rec_file = new(name, build, "exp_rec.txt");
    job_file = new(name, build, "exp_jobs.txt");
    irq_file = new(name, build, "exp_irq.txt");
    next_out();
    next_rec();
    next_job();
    next_irq();
    if (!irq_exact && irq_file.more) begin
      setup_fail("exp_irq.txt lists o_irq changes, which only +irq_exact compares");
    end
    $display("tb: %s, %0d cycles, %0d apb accesses, LANES %0d NTAPS %0d T_MAX %0d M_MAX %0d",
             name, cycles, apb.ops.size(), LANES, NTAPS, T_MAX, EQ_M_MAX);

    drive_stim();
    while (!stopped && (cycle < cycles || apb.phase != APB_IDLE)) begin
      @(posedge clk);
      edge_work();
      if (cycle >= cycles + APB_TAIL) begin
        tb_eq_pkg::error($sformatf("apb access still open %0d cycles after the run", APB_TAIL));
        stopped = 1;
      end
      if (tb_eq_pkg::errors >= tb_eq_pkg::max_errors) begin
        $display("stopped at cycle %0d after %0d errors", cycle, tb_eq_pkg::errors);
        stopped = 1;
      end
    end
    if (!stopped) begin
      leftovers();
    end
    $display("tb: compared %0d beats, %0d records, %0d job starts, %0d apb accesses", out_count,
             rec_count, job_count, apb_count);
    if (irq_exact) begin
      $display("tb: o_irq compared in every cycle, %0d changes", irq_count);
    end else begin
      $display("tb: o_irq cycles not listed by the model, checked at %0d STATUS reads and low while IRQ_EN is zero",
               irq_rule_count);
    end

    if (dump_out_fd != 0) begin
      $fclose(dump_out_fd);
      $fclose(dump_rec_fd);
    end
    if (tb_eq_pkg::errors == 0 && tb_eq_pkg::checks > 0) begin
      $display("PASS %s checks=%0d", name, tb_eq_pkg::checks);
      $finish;
    end else begin
      if (tb_eq_pkg::errors == 0) begin
        $display("FAIL %s nothing was compared", name);
      end else begin
        $display("FAIL %s errors=%0d checks=%0d first: %s", name, tb_eq_pkg::errors,
                 tb_eq_pkg::checks, tb_eq_pkg::first_error);
      end
      $fatal(1, "test failed");
    end
  end

endmodule
