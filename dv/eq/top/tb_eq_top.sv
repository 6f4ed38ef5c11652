module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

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

  bcr_eq_top u_dut (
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

  typedef struct {
    int cycle;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit err;
    bit rdata_any;
    logic [31:0] rdata;
    int line;
  } apb_op_t;

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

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

  // expected beats
  int out_fd;
  int out_line = 0;
  bit out_more = 0;
  int out_cycle;
  bit out_last;
  logic [TUSER_IN_W-1:0] out_user;
  logic [BEAT_W-1:0] out_data;
  int out_count = 0;

  // expected records
  int rec_fd;
  int rec_line = 0;
  bit rec_more = 0;
  int rec_cycle;
  logic [EQ_REC_W-1:0] rec_value;
  int rec_count = 0;

  // expected job starts
  int job_fd;
  int job_line = 0;
  bit job_more = 0;
  int job_cycle;
  int job_want;
  int job_count = 0;

  // expected o_irq changes
  int irq_fd;
  int irq_line = 0;
  bit irq_more = 0;
  int irq_cycle;
  bit irq_next;
  bit irq_level = 0;
  bit irq_wrong = 0;
  int irq_count = 0;

  // o_irq against STATUS and IRQ_EN, where exp_irq.txt does not list its cycles
  bit irq_exact = 0;
  logic [6:0] irq_enable = '0;
  int irq_enable_cycle = 0;
  int status_write_cycle = 0;
  int irq_rule_count = 0;

  // apb requester
  apb_op_t apb_ops[$];
  int apb_next = 0;
  apb_phase_e apb_phase = APB_IDLE;
  int apb_wait = 0;
  int apb_count = 0;

  // output beats and records written out with +dump
  int dump_out_fd = 0;
  int dump_rec_fd = 0;

  // file reading
  function automatic void setup_fail(input string msg);
    $display("FAIL %s %s", name, msg);
    $fatal(1, "testbench setup failed");
  endfunction

  function automatic int open_read(input string file);
    int fd;
    fd = $fopen({build, "/", file}, "r");
    if (fd == 0) begin
      setup_fail($sformatf("cannot open %s/%s", build, file));
    end
    return fd;
  endfunction

  function automatic bit is_space(input byte c);
    return c == " " || c == "\t" || c == "\n" || c == 8'd13;
  endfunction

  // next line that is neither blank nor a comment, split into words
  function automatic bit next_words(input int fd, inout int line_no, output string words[$]);
    string line;
    int start;
    forever begin
      line = "";
      if ($fgets(line, fd) == 0) begin
        return 0;
      end
      line_no++;
      words.delete();
      start = -1;
      for (int i = 0; i <= line.len(); i++) begin
        if (i == line.len() || is_space(line.getc(i))) begin
          if (start >= 0) begin
            words.push_back(line.substr(start, i - 1));
          end
          start = -1;
        end else if (start < 0) begin
          start = i;
        end
      end
      if (words.size() > 0 && words[0].getc(0) != "#") begin
        return 1;
      end
    end
  endfunction

  function automatic bit is_dec(input string word);
    if (word.len() == 0 || word.len() > 9) return 0;
    for (int i = 0; i < word.len(); i++) begin
      if (word.getc(i) < "0" || word.getc(i) > "9") return 0;
    end
    return 1;
  endfunction

  function automatic bit is_bit(input string word);
    return word == "0" || word == "1";
  endfunction

  // hex of at most width bits
  function automatic bit is_hex(input string word, input int width);
    int digits;
    if (word.len() == 0) return 0;
    digits = 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c;
      c = word.getc(i);
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) begin
        return 0;
      end
      if (digits > 0 || c != "0") digits++;
    end
    return digits <= (width + 3) / 4;
  endfunction

  function automatic logic [BEAT_W+3:0] hex_value(input string word);
    logic [BEAT_W+3:0] value;
    value = '0;
    void'($sscanf(word, "%h", value));
    return value;
  endfunction

  function automatic void read_cycles();
    int fd;
    int line_no;
    string words[$];
    fd = open_read("cycles.txt");
    line_no = 0;
    if (!next_words(fd, line_no, words) || words.size() != 1 || !is_dec(words[0])) begin
      setup_fail("cycles.txt cannot be read");
    end
    cycles = words[0].atoi();
    if (cycles < 1 || cycles > CYCLES_MAX) begin
      setup_fail($sformatf("cycles.txt: %0d cycles is out of range", cycles));
    end
    $fclose(fd);
  endfunction

  function automatic void read_apb();
    int fd;
    int line_no;
    int prev;
    string words[$];
    apb_op_t op;
    bit readable;
    fd = open_read("apb.txt");
    line_no = 0;
    prev = -1;
    while (next_words(fd, line_no, words)) begin
      readable = (words.size() == 6 || words.size() == 7) && is_dec(words[0]) && is_bit(words[1]);
      readable = readable && is_hex(words[2], 12) && is_hex(words[3], 32) && is_bit(words[4]);
      readable = readable && (words[5] == "x" || is_hex(words[5], 32));
      readable = readable && (words.size() == 6 || is_hex(words[6], 4));
      if (!readable) begin
        setup_fail($sformatf("apb.txt line %0d cannot be read", line_no));
      end
      op.line = line_no;
      op.cycle = words[0].atoi();
      op.write = words[1] == "1";
      op.addr = 12'(hex_value(words[2]));
      op.data = 32'(hex_value(words[3]));
      op.err = words[4] == "1";
      op.rdata_any = words[5] == "x";
      op.rdata = op.rdata_any ? '0 : 32'(hex_value(words[5]));
      op.strb = (words.size() == 7) ? 4'(hex_value(words[6])) : (op.write ? 4'hf : 4'h0);
      if (op.cycle <= prev) begin
        setup_fail($sformatf("apb.txt line %0d: cycle %0d not after %0d", line_no, op.cycle, prev));
      end
      if (op.cycle >= cycles) begin
        setup_fail($sformatf("apb.txt line %0d: cycle %0d past the run", line_no, op.cycle));
      end
      prev = op.cycle;
      apb_ops.push_back(op);
    end
    $fclose(fd);
  endfunction

  // each expected file is read one line ahead of the run
  function automatic void next_out();
    string words[$];
    int prev;
    logic [BEAT_W+3:0] data;
    prev = out_more ? out_cycle : -1;
    out_more = next_words(out_fd, out_line, words);
    if (!out_more) return;
    if (words.size() != 4 || !is_dec(words[0]) || !is_bit(words[1])
        || !is_hex(words[2], TUSER_IN_W) || !is_hex(words[3], BEAT_W)) begin
      setup_fail($sformatf("exp_out.txt line %0d cannot be read", out_line));
    end
    out_cycle = words[0].atoi();
    out_last = words[1] == "1";
    out_user = TUSER_IN_W'(hex_value(words[2]));
    data = hex_value(words[3]);
    out_data = data[BEAT_W-1:0];
    if (out_cycle <= prev) begin
      setup_fail($sformatf("exp_out.txt line %0d: cycle %0d not after %0d", out_line, out_cycle,
                           prev));
    end
  endfunction

  function automatic void next_rec();
    string words[$];
    int prev;
    prev = rec_more ? rec_cycle : -1;
    rec_more = next_words(rec_fd, rec_line, words);
    if (!rec_more) return;
    if (words.size() != 2 || !is_dec(words[0]) || !is_hex(words[1], EQ_REC_W)) begin
      setup_fail($sformatf("exp_rec.txt line %0d cannot be read", rec_line));
    end
    rec_cycle = words[0].atoi();
    rec_value = EQ_REC_W'(hex_value(words[1]));
    if (rec_cycle <= prev) begin
      setup_fail($sformatf("exp_rec.txt line %0d: cycle %0d not after %0d", rec_line, rec_cycle,
                           prev));
    end
  endfunction

  function automatic void next_job();
    string words[$];
    int prev;
    prev = job_more ? job_cycle : -1;
    job_more = next_words(job_fd, job_line, words);
    if (!job_more) return;
    if (words.size() != 2 || !is_dec(words[0]) || !is_dec(words[1])) begin
      setup_fail($sformatf("exp_jobs.txt line %0d cannot be read", job_line));
    end
    job_cycle = words[0].atoi();
    job_want = words[1].atoi();
    if (job_cycle <= prev || job_want >= (1 << EQ_SEQ_W)) begin
      setup_fail($sformatf("exp_jobs.txt line %0d out of order or out of range", job_line));
    end
  endfunction

  function automatic void next_irq();
    string words[$];
    int prev;
    prev = irq_more ? irq_cycle : -1;
    irq_more = next_words(irq_fd, irq_line, words);
    if (!irq_more) return;
    if (words.size() != 2 || !is_dec(words[0]) || !is_bit(words[1])) begin
      setup_fail($sformatf("exp_irq.txt line %0d cannot be read", irq_line));
    end
    irq_cycle = words[0].atoi();
    irq_next = words[1] == "1";
    if (irq_cycle <= prev) begin
      setup_fail($sformatf("exp_irq.txt line %0d: cycle %0d not after %0d", irq_line, irq_cycle,
                           prev));
    end
  endfunction

  // stimulus of the coming cycle
  function automatic void drive_stim();
    string words[$];
    logic [BEAT_W+3:0] data;
    bit readable;
    if (cycle < 0) begin
      rst_n <= 1'b0;
      return;
    end
    if (!stim_done && (cycle >= cycles || !next_words(stim_fd, stim_line, words))) begin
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
    readable = words.size() == 5 && is_bit(words[0]) && is_bit(words[1]) && is_bit(words[2]);
    readable = readable && is_hex(words[3], TUSER_IN_W) && is_hex(words[4], BEAT_W);
    if (!readable) begin
      setup_fail($sformatf("stim.txt line %0d cannot be read", stim_line));
    end
    data = hex_value(words[4]);
    rst_n <= words[0] == "1";
    s_tvalid <= words[1] == "1";
    s_tlast <= words[2] == "1";
    s_tuser <= TUSER_IN_W'(hex_value(words[3]));
    s_tdata <= data[BEAT_W-1:0];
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
    where = $sformatf("cycle %0d exp_out.txt line %0d", cycle, out_line);
    got = tuser_in_t'(m_tuser);
    want = tuser_in_t'(out_user);
    if (m_tlast !== out_last || m_tuser !== out_user) begin
      tb_eq_pkg::error($sformatf(
                       "%s: tlast %b start %b src %0d lanes %0d, expected tlast %b start %b src %0d lanes %0d",
                       where, m_tlast, got.start, got.src, got.lanes, out_last, want.start,
                       want.src, want.lanes));
    end
    if (m_tdata !== out_data) begin
      diffs = 0;
      for (int i = 0; i < 2 * LANES; i++) begin
        logic [SYM_PAIR_W-1:0] got_sym;
        logic [SYM_PAIR_W-1:0] want_sym;
        got_sym  = m_tdata[i*SYM_PAIR_W+:SYM_PAIR_W];
        want_sym = out_data[i*SYM_PAIR_W+:SYM_PAIR_W];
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
    due = out_more && out_cycle == cycle;
    if (due) begin
      tb_eq_pkg::count();
      out_count++;
      if (m_tvalid !== 1'b1) begin
        tb_eq_pkg::error($sformatf("cycle %0d exp_out.txt line %0d: no output beat", cycle,
                                   out_line));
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
    if (rec_more && rec_cycle == cycle) begin
      tb_eq_pkg::count();
      rec_count++;
      if (rec_valid !== 1'b1 || rec !== rec_value) begin
        tb_eq_pkg::error($sformatf("cycle %0d exp_rec.txt line %0d: o_rec_valid %b record %s, expected %s",
                                   cycle, rec_line, rec_valid, rec_text(rec), rec_text(rec_value)));
      end
      next_rec();
    end else if (rec_valid !== 1'b0) begin
      tb_eq_pkg::error($sformatf("cycle %0d: unexpected record %s", cycle, rec_text(rec)));
    end
  endfunction

  function automatic void check_job();
    if (job_more && job_cycle == cycle) begin
      tb_eq_pkg::count();
      job_count++;
      if (job_valid !== 1'b1 || job_seq !== EQ_SEQ_W'(job_want)) begin
        tb_eq_pkg::error($sformatf("cycle %0d exp_jobs.txt line %0d: job_valid %b seq %0d, expected a job of seq %0d",
                                   cycle, job_line, job_valid, job_seq, job_want));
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
    if (irq_more && irq_cycle == cycle) begin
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
  function automatic string op_text(input apb_op_t op);
    string kind;
    kind = op.write ? "write" : "read";
    return $sformatf("apb.txt line %0d (%s 0x%03h)", op.line, kind, op.addr);
  endfunction

  function automatic void apb_sample();
    apb_op_t op;
    bit table_cmd;
    if (apb_phase == APB_SETUP) begin
      apb_phase = APB_ACCESS;
      return;
    end
    if (apb_phase != APB_ACCESS) begin
      return;
    end
    op = apb_ops[apb_next];
    table_cmd = op.write && op.addr == ADDR_TBL_CMD;
    if (pready !== 1'b1) begin
      apb_wait++;
      if (apb_wait == (table_cmd ? TBL_WAIT_MAX : 0) + 1) begin
        tb_eq_pkg::error($sformatf("cycle %0d: %s, o_pready low for %0d cycles", cycle,
                                   op_text(op), apb_wait));
      end
      if (apb_wait > APB_TAIL) begin
        apb_phase = APB_IDLE;
        apb_next++;
      end
      return;
    end
    tb_eq_pkg::count();
    apb_count++;
    if (pslverr !== op.err) begin
      tb_eq_pkg::error($sformatf("cycle %0d: %s pslverr %b, expected %b", cycle, op_text(op),
                                 pslverr, op.err));
    end
    if (!op.write && !op.rdata_any && prdata !== op.rdata) begin
      tb_eq_pkg::error($sformatf("cycle %0d: %s read 0x%08h, expected 0x%08h", cycle,
                                 op_text(op), prdata, op.rdata));
    end
    irq_at_status(op);
    if (op.write && !op.err && pslverr === 1'b0) begin
      if (op.addr == ADDR_IRQ_EN) begin
        irq_enable = op.data[6:0];
        irq_enable_cycle = cycle;
      end else if (op.addr == ADDR_STATUS) begin
        status_write_cycle = cycle;
      end
    end
    apb_phase = APB_IDLE;
    apb_next++;
  endfunction

  function automatic void apb_drive();
    apb_op_t op;
    if (apb_phase == APB_ACCESS) begin
      penable <= 1'b1;
      return;
    end
    if (apb_next >= apb_ops.size() || apb_ops[apb_next].cycle > cycle) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      pstrb <= '0;
      return;
    end
    op = apb_ops[apb_next];
    if (op.cycle < cycle) begin
      tb_eq_pkg::error($sformatf("cycle %0d: %s could not start in its cycle %0d", cycle,
                                 op_text(op), op.cycle));
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= op.write;
    paddr <= op.addr;
    pwdata <= op.write ? op.data : '0;
    pstrb <= op.strb;
    pprot <= '0;
    apb_phase = APB_SETUP;
    apb_wait = 0;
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
    if (out_more) begin
      tb_eq_pkg::error($sformatf("exp_out.txt line %0d (cycle %0d) never reached", out_line,
                                 out_cycle));
    end
    if (rec_more) begin
      tb_eq_pkg::error($sformatf("exp_rec.txt line %0d (cycle %0d) never reached", rec_line,
                                 rec_cycle));
    end
    if (job_more) begin
      tb_eq_pkg::error($sformatf("exp_jobs.txt line %0d (cycle %0d) never reached", job_line,
                                 job_cycle));
    end
    if (irq_more) begin
      tb_eq_pkg::error($sformatf("exp_irq.txt line %0d (cycle %0d) never reached", irq_line,
                                 irq_cycle));
    end
    if (apb_next < apb_ops.size()) begin
      tb_eq_pkg::error($sformatf("%0d apb accesses left, the first %s", apb_ops.size() - apb_next,
                                 op_text(apb_ops[apb_next])));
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
    out_fd = open_read("exp_out.txt");
    rec_fd = open_read("exp_rec.txt");
    job_fd = open_read("exp_jobs.txt");
    irq_fd = open_read("exp_irq.txt");
    next_out();
    next_rec();
    next_job();
    next_irq();
    if (!irq_exact && irq_more) begin
      setup_fail("exp_irq.txt lists o_irq changes, which only +irq_exact compares");
    end
    $display("tb: %s, %0d cycles, %0d apb accesses, LANES %0d NTAPS %0d T_MAX %0d M_MAX %0d",
             name, cycles, apb_ops.size(), LANES, NTAPS, T_MAX, EQ_M_MAX);

    drive_stim();
    while (!stopped && (cycle < cycles || apb_phase != APB_IDLE)) begin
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
