`timescale 1ns / 1ps

module tb;

  import bcr_pkg::*;
  import bcr_tr_pkg::*;

  localparam int WATCHDOG_MARGIN = 64;
  localparam int MAX_ERRORS = 20;

  typedef struct {
    int cycle;
    logic last;
    logic [TUSER_IN_W-1:0] user;
    logic [BEAT_W-1:0] data;
  } out_want_t;

  typedef struct {
    int cycle;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit err;
    bit range;
    logic [31:0] a;
    logic [31:0] b;
  } apb_want_t;

  // clock and ports
  logic clk = 1'b0;
  always #1.0415 clk = ~clk;

  logic rst_n;
  logic s_tvalid;
  tr_beat_t s_tdata;
  logic g_tvalid;
  logic [TR_GRANT_W-1:0] g_tdata;
  logic g_tready;
  logic m_tvalid;
  logic [BEAT_W-1:0] m_tdata;
  logic [TUSER_IN_W-1:0] m_tuser;
  logic m_tlast;
  logic srec_valid;
  logic [TR_SREC_W-1:0] srec;
  logic erec_valid;
  logic [TR_EREC_W-1:0] erec;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  bcr_tr_top u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_s_tvalid  (s_tvalid),
      .i_s_tdata   (s_tdata),
      .i_g_tvalid  (g_tvalid),
      .i_g_tdata   (g_tdata),
      .o_g_tready  (g_tready),
      .o_m_tvalid  (m_tvalid),
      .o_m_tdata   (m_tdata),
      .o_m_tuser   (m_tuser),
      .o_m_tlast   (m_tlast),
      .o_srec_valid(srec_valid),
      .o_srec      (srec),
      .o_erec_valid(erec_valid),
      .o_erec      (erec),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  // vectors
  string name;
  string build;
  int cycles;
  int cycle = -1;
  int errors = 0;
  int checks = 0;
  string first_error = "";
  bit done = 0;

  int stim_fd;
  int stim_line = 0;
  int ctl_fd;
  int ctl_line = 0;
  out_want_t outs[$];
  int rec_cycle[2][$];
  logic [TR_SREC_W-1:0] rec_value[2][$];
  apb_want_t apbs[$];
  int apb_next = 0;

  function automatic void error(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s cycle %0d: %s", name, cycle, msg);
  endfunction

  function automatic void setup_fail(input string msg);
    $display("FAIL %s %s", name, msg);
    $fatal(1, "testbench setup failed");
  endfunction

  function automatic int open_file(input string file);
    int fd;
    fd = $fopen({build, "/", file}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/%s", build, file));
    return fd;
  endfunction

  function automatic void read_expected();
    int fd;
    string line;
    int n;
    int line_no;
    out_want_t o;
    apb_want_t a;
    int kind;
    int c;
    int w;
    int err;
    int rng;
    logic [TR_SREC_W-1:0] value;

    fd = open_file("cycles.txt");
    if ($fgets(line, fd) == 0 || $sscanf(line, "%d", cycles) != 1 || cycles <= 0) begin
      setup_fail("cycles.txt cannot be read");
    end
    $fclose(fd);

    fd = open_file("exp_out.txt");
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      n = $sscanf(line, "%d %d %h %h", o.cycle, w, o.user, o.data);
      if (n != 4) setup_fail($sformatf("exp_out.txt line %0d cannot be read", line_no));
      o.last = w[0];
      outs.push_back(o);
    end
    $fclose(fd);

    fd = open_file("exp_rec.txt");
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      n = $sscanf(line, "%d %d %h", c, kind, value);
      if (n != 3 || kind < 0 || kind > 1) begin
        setup_fail($sformatf("exp_rec.txt line %0d cannot be read", line_no));
      end
      rec_cycle[kind].push_back(c);
      rec_value[kind].push_back(value);
    end
    $fclose(fd);

    fd = open_file("apb.txt");
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      n = $sscanf(line, "%d %d %h %h %h %d %d %h %h", a.cycle, w, a.addr, a.data, a.strb, err, rng,
                  a.a, a.b);
      if (n != 9) setup_fail($sformatf("apb.txt line %0d cannot be read", line_no));
      a.write = w[0];
      a.err = err[0];
      a.range = rng[0];
      apbs.push_back(a);
    end
    $fclose(fd);

    stim_fd = open_file("stim.txt");
    ctl_fd = open_file("exp_ctl.txt");
  endfunction

  // inputs of the coming cycle
  function automatic void drive();
    string line;
    int r;
    int v;
    int gv;
    logic [TR_GRANT_W-1:0] gd;
    logic [TR_BEAT_W-1:0] sd;
    if (cycle >= cycles) begin
      rst_n <= 1'b1;
      s_tvalid <= 1'b0;
      s_tdata <= '0;
      g_tvalid <= 1'b0;
      g_tdata <= '0;
      return;
    end
    stim_line++;
    if ($fgets(line, stim_fd) == 0 || $sscanf(line, "%d %d %d %h %h", r, v, gv, gd, sd) != 5) begin
      setup_fail($sformatf("stim.txt line %0d cannot be read", stim_line));
    end
    rst_n <= r[0];
    s_tvalid <= v[0];
    s_tdata <= sd;
    g_tvalid <= gv[0];
    g_tdata <= gd;
  endfunction

  function automatic void drive_apb();
    apb_want_t a;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= '0;
    pwdata <= '0;
    pstrb <= '0;
    pprot <= '0;
    if (apb_next >= apbs.size()) return;
    a = apbs[apb_next];
    if (cycle == a.cycle || cycle == a.cycle + 1) begin
      psel <= 1'b1;
      penable <= cycle == a.cycle + 1;
      pwrite <= a.write;
      paddr <= a.addr;
      pwdata <= a.write ? a.data : '0;
      pstrb <= a.write ? a.strb : '0;
    end
  endfunction

  // outputs of the cycle that just ended
  function automatic void check_cycle();
    string line;
    int chk;
    string want_ready;
    string want_irq;
    logic [TR_SREC_W-1:0] want_rec[2];
    bit rec_due[2];
    logic rec_valid[2];
    logic [TR_SREC_W-1:0] rec_seen[2];
    ctl_line++;
    if ($fgets(line, ctl_fd) == 0 || $sscanf(line, "%d %s %s", chk, want_ready, want_irq) != 3) begin
      setup_fail($sformatf("exp_ctl.txt line %0d cannot be read", ctl_line));
    end

    // beats and records due this cycle are consumed whether or not it is checked
    rec_valid[0] = srec_valid;
    rec_valid[1] = erec_valid;
    rec_seen[0] = srec;
    rec_seen[1] = TR_SREC_W'(erec);
    for (int k = 0; k < 2; k++) begin
      rec_due[k] = rec_cycle[k].size() > 0 && rec_cycle[k][0] == cycle;
      want_rec[k] = '0;
      if (rec_due[k]) begin
        want_rec[k] = rec_value[k][0];
        void'(rec_cycle[k].pop_front());
        void'(rec_value[k].pop_front());
      end
    end
    if (chk == 0) begin
      if (outs.size() > 0 && outs[0].cycle == cycle) void'(outs.pop_front());
      return;
    end

    if (want_ready != "x") begin
      checks++;
      if (g_tready !== (want_ready == "1")) error($sformatf("o_g_tready %b, expected %s", g_tready, want_ready));
    end
    if (want_irq != "x") begin
      checks++;
      if (irq !== (want_irq == "1")) error($sformatf("o_irq %b, expected %s", irq, want_irq));
    end

    checks++;
    if (outs.size() > 0 && outs[0].cycle == cycle) begin
      out_want_t o;
      o = outs.pop_front();
      if (m_tvalid !== 1'b1) begin
        error("o_m_tvalid low, expected a beat");
      end else begin
        if (m_tuser !== o.user) error($sformatf("o_m_tuser %h, expected %h", m_tuser, o.user));
        if (m_tlast !== o.last) error($sformatf("o_m_tlast %b, expected %b", m_tlast, o.last));
        if (m_tdata !== o.data) report_data(o.data);
      end
    end else if (m_tvalid !== 1'b0 || m_tdata !== '0 || m_tuser !== '0 || m_tlast !== 1'b0) begin
      error($sformatf("output not idle: tvalid %b tuser %h tlast %b", m_tvalid, m_tuser, m_tlast));
    end

    for (int k = 0; k < 2; k++) begin
      checks++;
      if (rec_valid[k] !== rec_due[k]) begin
        error($sformatf("%s record valid %b, expected %b", k ? "end" : "start", rec_valid[k], rec_due[k]));
      end else if (rec_seen[k] !== want_rec[k]) begin
        error($sformatf("%s record %h, expected %h", k ? "end" : "start", rec_seen[k], want_rec[k]));
      end
    end

    check_apb();
  endfunction

  function automatic void report_data(input logic [BEAT_W-1:0] want);
    int first_lane;
    first_lane = -1;
    for (int lane = 0; lane < 2 * LANES; lane++) begin
      if (m_tdata[lane*2*SYM_W+:2*SYM_W] !== want[lane*2*SYM_W+:2*SYM_W] && first_lane < 0) begin
        first_lane = lane;
      end
    end
    error($sformatf("o_m_tdata differs, first at %s lane %0d: %h, expected %h",
                    first_lane >= LANES ? "Y" : "X", first_lane % LANES,
                    m_tdata[first_lane*2*SYM_W+:2*SYM_W], want[first_lane*2*SYM_W+:2*SYM_W]));
  endfunction

  function automatic void check_apb();
    apb_want_t a;
    if (apb_next >= apbs.size()) return;
    a = apbs[apb_next];
    if (cycle != a.cycle + 1) return;
    apb_next++;
    checks++;
    if (pready !== 1'b1) begin
      error($sformatf("APB %s 0x%03h: o_pready low in the access phase", a.write ? "write" : "read", a.addr));
      return;
    end
    if (pslverr !== a.err) begin
      error($sformatf("APB %s 0x%03h: o_pslverr %b, expected %b", a.write ? "write" : "read", a.addr,
                      pslverr, a.err));
    end
    if (a.write) return;
    checks++;
    if (a.range) begin
      if ($isunknown(prdata) || prdata < a.a || prdata > a.b) begin
        error($sformatf("APB read 0x%03h: %0d, expected %0d to %0d", a.addr, prdata, a.a, a.b));
      end
    end else if ($isunknown(prdata & a.b) || (prdata & a.b) !== (a.a & a.b)) begin
      error($sformatf("APB read 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h", a.addr, prdata, a.a,
                      a.b));
    end
  endfunction

  // cycle watchdog
  int watchdog = 0;
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (!done && cycles > 0 && watchdog > cycles + WATCHDOG_MARGIN) begin
      $display("FAIL %s watchdog: %0d cycles without finishing", name, watchdog);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    g_tvalid = 1'b0;
    g_tdata = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    if (!$value$plusargs("name=%s", name)) name = "tr_top";
    if (!$value$plusargs("build=%s", build)) setup_fail("no +build");
    read_expected();

    // the vectors begin in reset; cycle 0 is the first line of stim.txt
    cycle = 0;
    @(posedge clk);
    drive();
    drive_apb();
    for (int c = 1; c <= cycles; c++) begin
      @(posedge clk);
      cycle = c - 1;
      check_cycle();
      cycle = c;
      drive();
      drive_apb();
    end
    done = 1;

    if (outs.size() != 0) error($sformatf("%0d output beats never checked", outs.size()));
    if (rec_cycle[0].size() + rec_cycle[1].size() != 0) error("records left unchecked");
    if (apb_next != apbs.size()) error($sformatf("%0d APB accesses left", apbs.size() - apb_next));
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end else begin
      $display("FAIL %s errors=%0d checks=%0d first: %s", name, errors, checks, first_error);
      $fatal(1, "test failed");
    end
  end

endmodule
