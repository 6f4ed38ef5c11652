module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
  import tb_common_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CYCLES_MAX = 1_000_000;
  localparam int TAIL = 64;
  localparam int BURSTS_MAX = 64;
  localparam int SYM_PAIR_W = 2 * SYM_W;
  localparam int RAW_W = $bits(tuser_out_raw_t);
  localparam real BAUD = 30.72e9;
  localparam real STEP_UNIT = 4294967296.0;

  logic clk = 0;
  logic rst_n = 0;

`ifdef BCR_CHAIN_TR
  localparam bit TR_HEAD = 1;
`else
  localparam bit TR_HEAD = 0;
`endif

  // equalizer input
`ifdef BCR_CHAIN_TR
  logic eq_tvalid;
  logic [BEAT_W-1:0] eq_tdata;
  logic [TUSER_IN_W-1:0] eq_tuser;
  logic eq_tlast;

  tb_tr_stage u_tr (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .o_m_tvalid(eq_tvalid),
      .o_m_tdata (eq_tdata),
      .o_m_tuser (eq_tuser),
      .o_m_tlast (eq_tlast)
  );
`else
  logic eq_tvalid = 0;
  logic [BEAT_W-1:0] eq_tdata = '0;
  logic [TUSER_IN_W-1:0] eq_tuser = '0;
  logic eq_tlast = 0;
`endif

  // equalizer output, the carrier recovery input
  logic link_tvalid;
  logic [BEAT_W-1:0] link_tdata;
  logic [TUSER_IN_W-1:0] link_tuser;
  logic link_tlast;
  logic eq_rec_valid;
  logic [EQ_REC_W-1:0] eq_rec;

  // carrier recovery output
  logic cr_tvalid;
  logic cr_tready = 1;
  logic [BEAT_W-1:0] cr_tdata;
  logic [TUSER_OUT_W-1:0] cr_tuser;
  logic cr_tlast;

  // apb of both blocks
  apb_req_t eq_req = '0;
  logic eq_pready, eq_pslverr, eq_irq;
  logic [31:0] eq_prdata;
  apb_req_t cr_req = '0;
  logic cr_pready, cr_pslverr, cr_irq;
  logic [31:0] cr_prdata;
  int eq_apb_count = 0;
  int cr_apb_count = 0;

  bcr_eq_top u_eq (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_s_tvalid (eq_tvalid),
      .i_s_tdata  (eq_tdata),
      .i_s_tuser  (eq_tuser),
      .i_s_tlast  (eq_tlast),
      .o_m_tvalid (link_tvalid),
      .o_m_tdata  (link_tdata),
      .o_m_tuser  (link_tuser),
      .o_m_tlast  (link_tlast),
      .o_rec_valid(eq_rec_valid),
      .o_rec      (eq_rec),
      .i_psel     (eq_req.psel),
      .i_penable  (eq_req.penable),
      .i_pwrite   (eq_req.pwrite),
      .i_paddr    (eq_req.paddr),
      .i_pwdata   (eq_req.pwdata),
      .i_pstrb    (eq_req.pstrb),
      .i_pprot    (eq_req.pprot),
      .o_pready   (eq_pready),
      .o_prdata   (eq_prdata),
      .o_pslverr  (eq_pslverr),
      .o_irq      (eq_irq)
  );

  bcr_top u_cr (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_s_tvalid(link_tvalid),
      .i_s_tdata (link_tdata),
      .i_s_tuser (link_tuser),
      .i_s_tlast (link_tlast),
      .o_m_tvalid(cr_tvalid),
      .i_m_tready(cr_tready),
      .o_m_tdata (cr_tdata),
      .o_m_tuser (cr_tuser),
      .o_m_tlast (cr_tlast),
      .i_psel    (cr_req.psel),
      .i_penable (cr_req.penable),
      .i_pwrite  (cr_req.pwrite),
      .i_paddr   (cr_req.paddr),
      .i_pwdata  (cr_req.pwdata),
      .i_pstrb   (cr_req.pstrb),
      .i_pprot   (cr_req.pprot),
      .o_pready  (cr_pready),
      .o_prdata  (cr_prdata),
      .o_pslverr (cr_pslverr),
      .o_irq     (cr_irq)
  );

  tb_eq_port_checks u_eq_checks (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_m_tvalid (link_tvalid),
      .o_m_tdata  (link_tdata),
      .o_m_tuser  (link_tuser),
      .o_m_tlast  (link_tlast),
      .o_rec_valid(eq_rec_valid),
      .o_rec      (eq_rec),
      .i_psel     (eq_req.psel),
      .i_penable  (eq_req.penable),
      .i_pwrite   (eq_req.pwrite),
      .o_pready   (eq_pready),
      .o_prdata   (eq_prdata),
      .o_pslverr  (eq_pslverr),
      .o_irq      (eq_irq)
  );

  tb_port_checks u_cr_checks (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_s_tvalid(link_tvalid),
      .i_s_tdata (link_tdata),
      .i_s_tuser (link_tuser),
      .i_s_tlast (link_tlast),
      .o_m_tvalid(cr_tvalid),
      .i_m_tready(cr_tready),
      .o_m_tdata (cr_tdata),
      .o_m_tuser (cr_tuser),
      .o_m_tlast (cr_tlast),
      .i_psel    (cr_req.psel),
      .i_penable (cr_req.penable),
      .i_pwrite  (cr_req.pwrite),
      .i_paddr   (cr_req.paddr),
      .i_pwdata  (cr_req.pwdata),
      .i_pstrb   (cr_req.pstrb),
      .i_pprot   (cr_req.pprot),
      .o_pready  (cr_pready),
      .o_prdata  (cr_prdata),
      .o_pslverr (cr_pslverr),
      .o_irq     (cr_irq)
  );

  // tap table commands wait up to six cycles, source table accesses while the table is busy
  apb_requester eq_apb = new("eq/apb.txt");
  apb_requester cr_apb = new("cr/apb.txt");

  always #1 clk = ~clk;

  string name;
  string build;
  int cycles = 0;
  int cycle = -RESET_CYCLES;
  bit stopped = 0;

  int stim_fd;
  int stim_line = 0;
  bit stim_done = 0;

  // equalizer beats and records, at their cycles
  cycle_file eq_out_file;
  cycle_file eq_rec_file;
  tb_eq_pkg::beat_want_t eq_out_want;
  logic [EQ_REC_W-1:0] eq_rec_value;
  int eq_out_count = 0;
  int eq_rec_count = 0;

  // carrier recovery beats in order, each with the sent symbols that it is scored against
  int cr_out_fd;
  int cr_out_line = 0;
  bit cr_out_more = 0;
  bit cr_out_last;
  logic [TUSER_OUT_W-1:0] cr_out_user;
  logic [BEAT_W-1:0] cr_out_data;
  logic [BEAT_W-1:0] cr_sent;
  int cr_out_count = 0;

  // bursts in order: seq, src, first beat at the carrier recovery input, limit of its first
  // output beat, true step in 2^-32 turn per symbol
  int burst_count = 0;
  int burst_seq[BURSTS_MAX];
  int burst_src[BURSTS_MAX];
  int burst_in[BURSTS_MAX];
  int burst_limit[BURSTS_MAX];
  real burst_step[BURSTS_MAX];
  int cr_burst = 0;
  int burst_symbols = 0;
  int burst_errors = 0;
  int symbols_total = 0;
  int errors_total = 0;
  real error_square = 0.0;
  int estimated = 0;

  function automatic void setup_fail(input string msg);
    vector_fail(name, msg);
  endfunction

  function automatic int open_read(input string file);
    return vector_open(name, build, file);
  endfunction

  function automatic void read_cycles();
    cycles = read_number(name, build, "cycles.txt", 1, CYCLES_MAX);
  endfunction

  function automatic void read_bursts();
    int fd;
    int line_no;
    string line;
    fd = open_read("cr/bursts.txt");
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      if (burst_count >= BURSTS_MAX || $sscanf(line, "%d %d %d %d %f", burst_seq[burst_count],
          burst_src[burst_count], burst_in[burst_count], burst_limit[burst_count],
          burst_step[burst_count]) != 5) begin
        setup_fail($sformatf("cr/bursts.txt line %0d cannot be read", line_no));
      end
      burst_count++;
    end
    $fclose(fd);
    if (burst_count == 0) setup_fail("cr/bursts.txt lists no burst");
  endfunction

  function automatic void next_eq_out();
    eq_out_file.next(4);
    if (eq_out_file.more && !tb_eq_pkg::read_out(eq_out_file.words, eq_out_want)) begin
      eq_out_file.fail();
    end
  endfunction

  function automatic void next_eq_rec();
    eq_rec_file.next(2);
    if (eq_rec_file.more && !tb_eq_pkg::read_rec(eq_rec_file.words, eq_rec_value)) begin
      eq_rec_file.fail();
    end
  endfunction

  function automatic void next_cr_out();
    string line;
    cr_out_more = next_line(cr_out_fd, cr_out_line, line);
    if (!cr_out_more) return;
    if ($sscanf(line, "%d %h %h %h", cr_out_last, cr_out_user, cr_out_data, cr_sent) != 4) begin
      setup_fail($sformatf("cr/exp_out.txt line %0d cannot be read", cr_out_line));
    end
  endfunction

  // equalizer input of the coming cycle
  function automatic void drive_stim();
    string words[$];
    tb_eq_pkg::stim_t stim;
`ifdef BCR_CHAIN_TR
    // the timing recovery's stimulus holds the reset of all three blocks, which the other two
    // models take as the cycles before 0
    bit level;
    level = u_tr.drive(cycle + RESET_CYCLES);
    if (level != (cycle >= 0)) begin
      setup_fail($sformatf("tr/stim.txt: reset %b in cycle %0d", level, cycle));
    end
    rst_n <= level;
`else
    if (cycle < 0) begin
      rst_n <= 1'b0;
      return;
    end
    if (!stim_done && (cycle >= cycles || !next_words(stim_fd, stim_line, words))) begin
      stim_done = 1;
    end
    if (stim_done) begin
      rst_n <= 1'b1;
      eq_tvalid <= 1'b0;
      eq_tlast <= 1'b0;
      eq_tuser <= '0;
      eq_tdata <= '0;
      return;
    end
    if (!tb_eq_pkg::read_stim(words, stim)) begin
      setup_fail($sformatf("eq/stim.txt line %0d cannot be read", stim_line));
    end
    rst_n <= stim.rst_n;
    eq_tvalid <= stim.valid;
    eq_tlast <= stim.last;
    eq_tuser <= stim.user;
    eq_tdata <= stim.data;
`endif
  endfunction

  function automatic int symbol_diffs(input logic [BEAT_W-1:0] got, input logic [BEAT_W-1:0] want,
                                      input string where);
    int diffs;
    diffs = 0;
    for (int i = 0; i < 2 * LANES; i++) begin
      logic [SYM_PAIR_W-1:0] got_sym;
      logic [SYM_PAIR_W-1:0] want_sym;
      got_sym  = got[i*SYM_PAIR_W+:SYM_PAIR_W];
      want_sym = want[i*SYM_PAIR_W+:SYM_PAIR_W];
      if (got_sym !== want_sym) begin
        if (diffs < 4) begin
          $display("  %s: %s lane %0d got (%0d,%0d) expected (%0d,%0d)", where,
                   (i < LANES) ? "x" : "y", i % LANES, $signed(got_sym[SYM_W-1:0]),
                   $signed(got_sym[SYM_PAIR_W-1:SYM_W]), $signed(want_sym[SYM_W-1:0]),
                   $signed(want_sym[SYM_PAIR_W-1:SYM_W]));
        end
        diffs++;
      end
    end
    return diffs;
  endfunction

  // equalizer output against its cycle model
  function automatic void check_eq_out();
    string where;
    int diffs;
    if (eq_out_file.more && eq_out_file.cycle == cycle) begin
      where = $sformatf("cycle %0d eq/exp_out.txt line %0d", cycle, eq_out_file.line);
      tb_eq_pkg::count();
      eq_out_count++;
      if (link_tvalid !== 1'b1) begin
        tb_eq_pkg::error($sformatf("%s: no equalizer output beat", where));
      end else begin
        if (link_tlast !== eq_out_want.last || link_tuser !== eq_out_want.user) begin
          tb_eq_pkg::error($sformatf("%s: tlast %b tuser 0x%04h, expected tlast %b tuser 0x%04h",
                                     where, link_tlast, link_tuser, eq_out_want.last, eq_out_want.user));
        end
        if (link_tdata !== eq_out_want.data) begin
          diffs = symbol_diffs(link_tdata, eq_out_want.data, where);
          tb_eq_pkg::error($sformatf("%s: tdata differs in %0d of %0d symbols", where, diffs,
                                     2 * LANES));
        end
      end
      next_eq_out();
    end else if (link_tvalid !== 1'b0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: unexpected equalizer output beat", cycle));
    end
  endfunction

  function automatic void check_eq_rec();
    if (eq_rec_file.more && eq_rec_file.cycle == cycle) begin
      tb_eq_pkg::count();
      eq_rec_count++;
      if (eq_rec_valid !== 1'b1 || eq_rec !== eq_rec_value) begin
        tb_eq_pkg::error($sformatf("cycle %0d eq/exp_rec.txt line %0d: o_rec_valid %b record 0x%h, expected 0x%h",
                                   cycle, eq_rec_file.line, eq_rec_valid, eq_rec, eq_rec_value));
      end
      next_eq_rec();
    end else if (eq_rec_valid !== 1'b0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: unexpected equalizer record 0x%h", cycle, eq_rec));
    end
  endfunction

  // a symbol is wrong when the sign of I or of Q differs from the sent symbol
  function automatic void score_symbols();
    for (int i = 0; i < 2 * LANES; i++) begin
      logic [SYM_PAIR_W-1:0] got_sym;
      logic [SYM_PAIR_W-1:0] sent_sym;
      got_sym  = cr_tdata[i*SYM_PAIR_W+:SYM_PAIR_W];
      sent_sym = cr_sent[i*SYM_PAIR_W+:SYM_PAIR_W];
      if (sent_sym == '0) continue;
      burst_symbols++;
      if (got_sym[SYM_W-1] != sent_sym[SYM_W-1]
          || got_sym[SYM_PAIR_W-1] != sent_sym[SYM_PAIR_W-1]) begin
        burst_errors++;
      end
    end
  endfunction

  function automatic void close_burst();
    tuser_out_raw_t raw;
    real est;
    real error_mhz;
    raw = tuser_out_raw_t'(cr_tuser[RAW_W-1:0]);
    est = real'($signed(raw.rec.res.est));
    error_mhz = (est - burst_step[cr_burst]) / STEP_UNIT * BAUD / 1.0e6;
    if (raw.rec.res.reason == FB_NONE || raw.rec.res.reason == FB_QUALITY) begin
      estimated++;
      error_square += error_mhz * error_mhz;
    end
    $display("burst seq %0d src %0d: offset %9.3f MHz, estimate %9.3f MHz, error %8.3f MHz, reason %0d, sync x %0d/%0d y %0d/%0d, symbol errors %0d of %0d",
             raw.seq, raw.src, burst_step[cr_burst] / STEP_UNIT * BAUD / 1.0e6,
             est / STEP_UNIT * BAUD / 1.0e6, error_mhz, raw.rec.res.reason, raw.rec.found_x,
             raw.rec.rot_x, raw.rec.found_y, raw.rec.rot_y, burst_errors, burst_symbols);
    symbols_total += burst_symbols;
    errors_total += burst_errors;
    burst_symbols = 0;
    burst_errors = 0;
    cr_burst++;
  endfunction

  // carrier recovery output against its model, in order, since its timing is only bounded
  function automatic void check_cr_out();
    string where;
    int diffs;
    tuser_out_raw_t raw;
    if (cr_tvalid !== 1'b1) return;
    where = $sformatf("cycle %0d cr/exp_out.txt line %0d", cycle, cr_out_line);
    if (!cr_out_more || cr_burst >= burst_count) begin
      tb_pkg::error($sformatf("cycle %0d: carrier recovery output beat past the expected ones",
                              cycle));
      return;
    end
    tb_pkg::count();
    cr_out_count++;
    raw = tuser_out_raw_t'(cr_tuser[RAW_W-1:0]);
    if (cr_tlast !== cr_out_last || cr_tuser !== cr_out_user) begin
      tb_pkg::error($sformatf("%s: tlast %b tuser 0x%h, expected tlast %b tuser 0x%h", where,
                              cr_tlast, cr_tuser, cr_out_last, cr_out_user));
    end
    if (cr_tdata !== cr_out_data) begin
      diffs = symbol_diffs(cr_tdata, cr_out_data, where);
      tb_pkg::error($sformatf("%s: tdata differs in %0d of %0d symbols", where, diffs, 2 * LANES));
    end

    // first beat within the latency bound
    if (raw.first) begin
      tb_pkg::count();
      if (cycle > burst_limit[cr_burst]) begin
        tb_pkg::error($sformatf("%s: first beat of seq %0d at %0d cycles after its input, limit %0d",
                                where, burst_seq[cr_burst], cycle - burst_in[cr_burst],
                                burst_limit[cr_burst] - burst_in[cr_burst]));
      end
    end
    score_symbols();
    if (cr_tlast === 1'b1) close_burst();
    next_cr_out();
  endfunction

  // apb requesters
  function automatic void apb_report();
    while (eq_apb.errors.size() > 0) begin
      tb_eq_pkg::error(eq_apb.errors.pop_front());
    end
    tb_eq_pkg::count(eq_apb.checks);
    eq_apb.checks = 0;
    while (cr_apb.errors.size() > 0) begin
      tb_pkg::error(cr_apb.errors.pop_front());
    end
    tb_pkg::count(cr_apb.checks);
    cr_apb.checks = 0;
  endfunction

  function automatic void read_apb();
    tb_common_pkg::read_apb(name, build, "eq/apb.txt", eq_apb.ops);
    eq_apb.table_first = 12'h080;
    eq_apb.table_last = 12'h080;
    eq_apb.table_wait = 6;
    tb_common_pkg::read_apb(name, build, "cr/apb.txt", cr_apb.ops);
    cr_apb.table_first = 12'h400;
    cr_apb.table_last = 12'h7fc;
    cr_apb.table_wait = TAIL;
  endfunction

  function automatic void apb_sample();
    eq_apb.sample(cycle, rst_n, eq_pready, eq_prdata, eq_pslverr);
    cr_apb.sample(cycle, rst_n, cr_pready, cr_prdata, cr_pslverr);
    eq_apb_count += int'(eq_apb.done);
    cr_apb_count += int'(cr_apb.done);
    apb_report();
  endfunction

  function automatic void apb_drive();
    eq_req <= eq_apb.drive(cycle, rst_n, 1'b0);
    cr_req <= cr_apb.drive(cycle, rst_n, 1'b0);
    apb_report();
  endfunction

  function automatic void edge_work();
`ifdef BCR_CHAIN_TR
    u_tr.check(cycle + RESET_CYCLES);
`endif
    if (cycle >= 0) begin
      check_eq_out();
      check_eq_rec();
      check_cr_out();
      apb_sample();
    end
    cycle++;
    drive_stim();
    apb_drive();
  endfunction

  function automatic void leftovers();
`ifdef BCR_CHAIN_TR
    u_tr.leftovers();
`endif
    if (eq_out_file.more) begin
      tb_eq_pkg::error($sformatf("eq/exp_out.txt line %0d (cycle %0d) never reached", eq_out_file.line,
                                 eq_out_file.cycle));
    end
    if (eq_rec_file.more) begin
      tb_eq_pkg::error($sformatf("eq/exp_rec.txt line %0d (cycle %0d) never reached", eq_rec_file.line,
                                 eq_rec_file.cycle));
    end
    if (cr_out_more) begin
      tb_pkg::error($sformatf("cr/exp_out.txt line %0d never reached", cr_out_line));
    end
    if (cr_burst != burst_count) begin
      tb_pkg::error($sformatf("%0d of %0d bursts left the carrier recovery", cr_burst,
                              burst_count));
    end
    if (!eq_apb.idle()) begin
      tb_eq_pkg::error($sformatf("%0d equalizer apb accesses not done", eq_apb.left()));
    end
    if (!cr_apb.idle()) begin
      tb_pkg::error($sformatf("%0d carrier recovery apb accesses not done", cr_apb.left()));
    end
  endfunction

  // the timing recovery's tallies, zero without it
  function automatic int tr_errors();
`ifdef BCR_CHAIN_TR
    return u_tr.errors;
`else
    return 0;
`endif
  endfunction

  function automatic int tr_checks();
`ifdef BCR_CHAIN_TR
    return u_tr.checks;
`else
    return 0;
`endif
  endfunction

  function automatic string tr_first_error();
`ifdef BCR_CHAIN_TR
    return u_tr.first_error;
`else
    return "";
`endif
  endfunction

  initial begin : watchdog
    wait (cycles > 0);
    repeat (RESET_CYCLES + cycles + TAIL) @(posedge clk);
    $display("FAIL %s watchdog: %0d cycles without an end", name, cycles + TAIL);
    $fatal(1, "watchdog");
  end

  initial begin
    int errors;
    int checks;
    if (!$value$plusargs("name=%s", name)) name = "unnamed";
    tb_pkg::test_name = name;
    tb_eq_pkg::test_name = name;
    if (!$value$plusargs("build=%s", build)) setup_fail("no +build=<dir>");
    void'($value$plusargs("max_errors=%d", tb_pkg::max_errors));
    tb_eq_pkg::max_errors = tb_pkg::max_errors;

    read_cycles();
    read_bursts();
    read_apb();
`ifdef BCR_CHAIN_TR
    u_tr.setup(name, build);
`else
    stim_fd = open_read("eq/stim.txt");
`endif
    eq_out_file = new(name, build, "eq/exp_out.txt");
    eq_rec_file = new(name, build, "eq/exp_rec.txt");
    cr_out_fd = open_read("cr/exp_out.txt");
    next_eq_out();
    next_eq_rec();
    next_cr_out();
    $display("tb: %s, %0d cycles, %0d bursts, LANES %0d NTAPS %0d T_MAX %0d N_MAX %0d", name,
             cycles, burst_count, LANES, NTAPS, T_MAX, N_MAX);

    drive_stim();
    while (!stopped && cycle < cycles) begin
      @(posedge clk);
      edge_work();
      if (tb_pkg::errors + tb_eq_pkg::errors + tr_errors() >= tb_pkg::max_errors) begin
        $display("stopped at cycle %0d after %0d errors", cycle,
                 tb_pkg::errors + tb_eq_pkg::errors + tr_errors());
        stopped = 1;
      end
    end
    @(posedge clk);
    if (!stopped) leftovers();

`ifdef BCR_CHAIN_TR
    $display("tb: timing recovery %0d beats, %0d records, %0d apb accesses, %0d errors",
             u_tr.out_count, u_tr.rec_count, u_tr.apb_count, u_tr.errors);
`endif
    $display("tb: equalizer %0d beats, %0d records, %0d apb accesses, %0d errors", eq_out_count,
             eq_rec_count, eq_apb_count, tb_eq_pkg::errors);
    $display("tb: carrier recovery %0d beats, %0d bursts, %0d apb accesses, %0d errors",
             cr_out_count, cr_burst, cr_apb_count, tb_pkg::errors);
    if (estimated > 0) begin
      $display("FIGURE %s estimate error rms %.3f MHz over %0d estimated bursts", name,
               $sqrt(error_square / estimated), estimated);
    end else begin
      $display("FIGURE %s estimate error: no burst was estimated", name);
    end
    $display("FIGURE %s symbol errors after sync %0d of %0d symbols", name, errors_total,
             symbols_total);

    errors = tb_pkg::errors + tb_eq_pkg::errors + tr_errors();
    checks = tb_pkg::checks + tb_eq_pkg::checks + tr_checks();
    if (errors == 0 && tb_eq_pkg::checks > 0 && tb_pkg::checks > 0 && (!TR_HEAD || tr_checks() > 0))
    begin
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end else begin
      if (errors == 0) begin
        $display("FAIL %s a block was not compared (timing recovery %0d, equalizer %0d, carrier recovery %0d checks)",
                 name, tr_checks(), tb_eq_pkg::checks, tb_pkg::checks);
      end else begin
        $display("FAIL %s errors=%0d checks=%0d first: %s", name, errors, checks,
                 (tr_errors() > 0) ? tr_first_error() :
                 (tb_eq_pkg::errors > 0) ? tb_eq_pkg::first_error : tb_pkg::first_error);
      end
      $fatal(1, "test failed");
    end
  end

endmodule
