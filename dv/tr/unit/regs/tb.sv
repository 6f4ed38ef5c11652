module tb;
  import bcr_pkg::*;
  import bcr_tr_pkg::*;

  localparam int WATCHDOG_MARGIN = 100;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // unit
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic       [          11:0] paddr;
  logic       [          31:0] pwdata;
  logic       [           3:0] pstrb;
  logic       [           2:0] pprot;
  logic                        pready;
  logic       [          31:0] prdata;
  logic                        pslverr;
  logic       [   TR_TS_W-1:0] now;
  tr_events_t                  events;
  logic       [  TR_THR_W-1:0] thr;
  logic       [TR_LEVEL_W-1:0] level;
  logic       [    TR_H_W-1:0] half;
  logic       [  TR_PAT_W-1:0] pattern;
  logic                        irq;

  bcr_tr_regs u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_pstrb  (pstrb),
      .i_pprot  (pprot),
      .o_pready (pready),
      .o_prdata (prdata),
      .o_pslverr(pslverr),
      .i_now    (now),
      .i_events (events),
      .o_thr    (thr),
      .o_level  (level),
      .o_half   (half),
      .o_pattern(pattern),
      .o_irq    (irq)
  );

  string name;
  string build;
  int    fd;
  int    cycle;
  int    checks;
  int    errors;
  int    watchdog;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (watchdog > 0 && cycle > watchdog) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $finish;
    end
  end

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display("FAIL %s cycle %0d: %s", name, cycle, message);
      end
    end
  endfunction

  task automatic run();
    int lanes;
    int w_max;
    int d;
    int ncycles;
    int code;
    logic in_rst_n;
    logic in_psel;
    logic in_penable;
    logic in_pwrite;
    logic [11:0] in_paddr;
    logic [31:0] in_pwdata;
    logic [3:0] in_pstrb;
    logic [2:0] in_pprot;
    logic [31:0] in_now;
    logic [31:0] in_events;
    int chk;
    int want_pready;
    int want_pslverr;
    int read_kind;
    logic [31:0] read_low;
    logic [31:0] read_high;
    logic [31:0] read_mask;
    logic [31:0] want_thr;
    logic [31:0] want_level;
    logic [31:0] want_half;
    int irq_chk;
    int want_irq;
    logic [TR_PAT_W-1:0] want_pattern;

    code = $fscanf(fd, "%d %d %d %d\n", lanes, w_max, d, ncycles);
    if (code != 4 || lanes != LANES || w_max != TR_W_MAX || d != TR_D) begin
      $display("FAIL %s vectors for LANES %0d W_MAX %0d D %0d, build has %0d %0d %0d", name, lanes,
               w_max, d, LANES, TR_W_MAX, TR_D);
      $finish;
    end
    watchdog = cycle + ncycles + WATCHDOG_MARGIN;

    for (int step = 0; step < ncycles; step++) begin
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %d %d %d %d %h %h %h %h %h %h %d %d %h\n",
          in_rst_n,
          in_psel,
          in_penable,
          in_pwrite,
          in_paddr,
          in_pwdata,
          in_pstrb,
          in_pprot,
          in_now,
          in_events,
          chk,
          want_pready,
          want_pslverr,
          read_kind,
          read_low,
          read_high,
          read_mask,
          want_thr,
          want_level,
          want_half,
          irq_chk,
          want_irq,
          want_pattern
      );
      if (code != 23) begin
        $display("FAIL %s vector line %0d unreadable", name, step + 2);
        $finish;
      end

      // inputs a tenth of a cycle after the edge, outputs checked shortly before the next
      rst_n = in_rst_n;
      psel = in_psel;
      penable = in_penable;
      pwrite = in_pwrite;
      paddr = in_paddr;
      pwdata = in_pwdata;
      pstrb = in_pstrb;
      pprot = in_pprot;
      now = in_now;
      events = tr_events_t'(in_events);
      #7;

      if (chk != 0) begin
        check(pready === want_pready[0], $sformatf("pready %b, expected %0d", pready, want_pready));
        check(pslverr === want_pslverr[0], $sformatf(
              "pslverr %b at %h (write %b, data %h, strobes %h), expected %0d",
              pslverr,
              paddr,
              pwrite,
              pwdata,
              pstrb,
              want_pslverr
              ));
        if (read_kind == 1) begin
          check((prdata & read_mask) === (read_low & read_mask), $sformatf(
                "read %h returned %h, expected %h under mask %h", paddr, prdata, read_low, read_mask
                ));
        end else if (read_kind == 2) begin
          check(prdata >= read_low && prdata <= read_high, $sformatf(
                "read %h returned %0d, expected %0d to %0d", paddr, prdata, read_low, read_high));
        end
        check(thr === TR_THR_W'(want_thr), $sformatf("thr %h, expected %h", thr, want_thr));
        check(level === TR_LEVEL_W'(want_level), $sformatf(
              "level %0d, expected %0d", level, want_level));
        check(half === TR_H_W'(want_half), $sformatf("half %0d, expected %0d", half, want_half));
        check(pattern === want_pattern, $sformatf("pattern %h, expected %h", pattern, want_pattern
              ));
        if (irq_chk != 0) begin
          check(irq === want_irq[0], $sformatf("irq %b, expected %0d", irq, want_irq));
        end
      end
      @(posedge clk);
      #1;
    end
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    watchdog = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    now = '0;
    events = '0;
    if (!$value$plusargs("name=%s", name)) begin
      name = "regs";
    end
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $finish;
    end
    @(posedge clk);
    #1;
    run();
    $fclose(fd);
    if (checks == 0) begin
      $display("FAIL %s nothing checked", name);
    end else if (errors > 0) begin
      $display("FAIL %s %0d errors in %0d checks", name, errors, checks);
    end else begin
      $display("PASS %s checks=%0d", name, checks);
    end
    $finish;
  end

endmodule
