module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TBL_WAIT_MAX = 64;

  logic               clk;
  logic               rst_n;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic               pready;
  logic        [31:0] prdata;
  logic               pslverr;
  eq_cfg_t            cfg;
  bank_t              bank0;
  bank_t              bank1;
  logic               tbl_req_valid;
  eq_tbl_req_t        tbl_req;
  logic               tbl_ack;
  eq_tbl_rsp_t        tbl_rsp;
  eq_events_t         events;
  logic               irq;

  bcr_eq_regs u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_cfg          (cfg),
      .o_bank0        (bank0),
      .o_bank1        (bank1),
      .o_tbl_req_valid(tbl_req_valid),
      .o_tbl_req      (tbl_req),
      .i_tbl_ack      (tbl_ack),
      .i_tbl_rsp      (tbl_rsp),
      .i_events       (events),
      .o_irq          (irq)
  );

  string name;
  string build;
  int    ops_fd;
  int    now;
  int    checks;
  int    errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) now++;

  function automatic void fail(input string message);
    errors++;
    $display("FAIL %s cycle %0d: %s", name, now, message);
  endfunction

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // inputs change just after the edge, outputs are sampled just before it
  task automatic next_cycle();
    @(posedge clk);
    #0.1;
  endtask

  task automatic settle();
    #1.5;
  endtask

  function automatic void bus_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endfunction

  // setup phase, then one zero-wait access phase with the events pulsed in it
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input logic [8:0] access_events,
                     output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom_range(0, 7));
    settle();
    check(!pready && !tbl_req_valid, "pready or a table request in the setup phase");
    next_cycle();
    penable = 1'b1;
    events = eq_events_t'(access_events);
    settle();
    check(pready, $sformatf("no pready in the access phase at %h", addr));
    check(!tbl_req_valid, $sformatf("table request for an access at %h", addr));
    rdata = prdata;
    err = pslverr;
    next_cycle();
    events = '0;
    bus_idle();
  endtask

  task automatic op_read();
    logic [31:0] addr;
    string       want_text;
    logic [31:0] want;
    int          want_err;
    logic [31:0] rdata;
    logic        err;
    void'($fscanf(ops_fd, "%h %s %d\n", addr, want_text, want_err));
    apb(1'b0, addr[11:0], '0, 4'h0, '0, rdata, err);
    check(err == want_err[0], $sformatf("read %h pslverr %0d, expected %0d", addr, err, want_err));
    if (want_text != "x") begin
      void'($sscanf(want_text, "%h", want));
      check(rdata === want, $sformatf("read %h returned %h, expected %h", addr, rdata, want));
    end
  endtask

  task automatic op_write(input logic with_events);
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] extra;
    int          want_err;
    logic [31:0] rdata;
    logic        err;
    void'($fscanf(ops_fd, "%h %h %h %d\n", addr, data, extra, want_err));
    if (with_events) begin
      apb(1'b1, addr[11:0], data, 4'hf, extra[8:0], rdata, err);
    end else begin
      apb(1'b1, addr[11:0], data, extra[3:0], '0, rdata, err);
    end
    check(err == want_err[0], $sformatf("write %h of %h pslverr %0d, expected %0d", addr, data,
                                        err, want_err));
  endtask

  task automatic op_events();
    logic [31:0] mask;
    void'($fscanf(ops_fd, "%h\n", mask));
    events = eq_events_t'(mask[8:0]);
    next_cycle();
    events = '0;
  endtask

  task automatic op_check();
    logic [63:0] want_cfg;
    int          want_irq;
    void'($fscanf(ops_fd, "%h %d\n", want_cfg, want_irq));
    settle();
    check(cfg == eq_cfg_t'(want_cfg), $sformatf("cfg %h, expected %h", cfg, want_cfg));
    check(irq == want_irq[0], $sformatf("irq %0d, expected %0d", irq, want_irq));
    next_cycle();
  endtask

  task automatic op_bank();
    int          bank;
    bank_t       want;
    void'($fscanf(ops_fd, "%d %h\n", bank, want));
    settle();
    check(((bank == 0) ? bank0 : bank1) === want, $sformatf("bank %0d differs", bank));
    next_cycle();
  endtask

  // a write applied one cycle after its access
  task automatic op_piped();
    logic [31:0] addr;
    logic [31:0] data;
    logic [63:0] old_cfg;
    logic [63:0] new_cfg;
    int          bank;
    bank_t       old_bank;
    bank_t       new_bank;
    void'($fscanf(ops_fd, "%h %h %h %h %d %h %h\n", addr, data, old_cfg, new_cfg, bank, old_bank,
                  new_bank));
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr[11:0];
    pwdata = data;
    pstrb = 4'hf;
    next_cycle();
    penable = 1'b1;
    settle();
    check(pready && !pslverr, $sformatf("piped write %h not accepted", addr));
    check(cfg == eq_cfg_t'(old_cfg), "cfg changed in the access cycle");
    next_cycle();
    bus_idle();
    settle();
    check(cfg == eq_cfg_t'(old_cfg), $sformatf("cfg %h in the cycle after the access, expected %h",
                                             cfg, old_cfg));
    check(((bank == 0) ? bank0 : bank1) === old_bank, "bank changed in the cycle after the access");
    next_cycle();
    settle();
    check(cfg == eq_cfg_t'(new_cfg), $sformatf("cfg %h two cycles after the access, expected %h",
                                             cfg, new_cfg));
    check(((bank == 0) ? bank0 : bank1) === new_bank, "bank not written two cycles after the access");
    next_cycle();
  endtask

  // table command against a responder that acknowledges after a delay
  task automatic op_table();
    logic [31:0] data;
    int          want_err;
    int          delay;
    int          rsp_valid;
    tap_set_t    rsp_set;
    tap_set_t    req_set;
    int          waited;
    logic [31:0] rdata;
    logic        err;
    void'($fscanf(ops_fd, "%h %d %d %d %h %h\n", data, want_err, delay, rsp_valid, rsp_set,
                  req_set));
    if (want_err != 0) begin
      apb(1'b1, 12'h080, data, 4'hf, '0, rdata, err);
      check(err, "illegal table command accepted");
      return;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'h080;
    pwdata = data;
    pstrb = 4'hf;
    settle();
    check(!tbl_req_valid, "table request in the setup phase");
    next_cycle();
    penable = 1'b1;
    waited = 0;
    forever begin
      if (waited == delay) begin
        tbl_ack = 1'b1;
        tbl_rsp.valid = rsp_valid[0];
        tbl_rsp.set = rsp_set;
      end
      settle();
      check(tbl_req_valid, "no table request while the command waits");
      check(tbl_req.op == tbl_op_e'(data[9:8]) && tbl_req.idx == data[7:0],
            $sformatf("table request op %0d idx %0d, expected %0d %0d", tbl_req.op, tbl_req.idx,
                      data[9:8], data[7:0]));
      check(tbl_req.set === req_set, "table request set is not the window");
      if (waited < delay) begin
        check(!pready, "pready before the acknowledge");
      end else begin
        check(pready && !pslverr, "no pready with the acknowledge");
      end
      if (pready || waited > TBL_WAIT_MAX) break;
      next_cycle();
      waited++;
    end
    next_cycle();
    tbl_ack = 1'b0;
    tbl_rsp = '0;
    bus_idle();
    settle();
    check(!tbl_req_valid, "table request after the command");
    next_cycle();
  endtask

  task automatic op_reset();
    int          cycles;
    logic [31:0] rdata;
    void'($fscanf(ops_fd, "%d\n", cycles));
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    paddr = 12'h000;
    repeat (cycles) begin
      next_cycle();
      penable = 1'b1;
      settle();
      check(!pready, "pready in reset");
    end
    next_cycle();
    bus_idle();
    rst_n = 1'b1;
    rdata = '0;
  endtask

  task automatic op_idle();
    int cycles;
    void'($fscanf(ops_fd, "%d\n", cycles));
    repeat (cycles) next_cycle();
  endtask

  initial begin
    string tag;
    string tag_lanes;
    string tag_ntaps;
    string tag_ops;
    int    lanes;
    int    ntaps;
    int    ops;
    int    done;
    if (!$value$plusargs("name=%s", name)) name = "regs";
    if (!$value$plusargs("build=%s", build)) build = ".";
    checks = 0;
    errors = 0;
    now = 0;
    done = 0;
    bus_idle();
    events = '0;
    tbl_ack = 1'b0;
    tbl_rsp = '0;
    ops_fd = $fopen({build, "/regs_ops.txt"}, "r");
    if (ops_fd == 0) begin
      $display("FAIL %s cannot open %s/regs_ops.txt", name, build);
      $fatal(1);
    end
    if ($fscanf(ops_fd, "%s %d %s %d %s %d\n", tag_lanes, lanes, tag_ntaps, ntaps, tag_ops, ops)
        != 6 || lanes != LANES || ntaps != NTAPS) begin
      $display("FAIL %s operations are for another build", name);
      $fatal(1);
    end
    rst_n = 1'b0;
    repeat (4) begin
      next_cycle();
      psel = 1'b1;
      penable = 1'b1;
      settle();
      check(!pready, "pready in reset");
    end
    bus_idle();
    rst_n = 1'b1;
    while ($fscanf(ops_fd, "%s ", tag) == 1) begin
      case (tag)
        "R": op_read();
        "W": op_write(1'b0);
        "X": op_write(1'b1);
        "E": op_events();
        "C": op_check();
        "B": op_bank();
        "P": op_piped();
        "T": op_table();
        "Z": op_reset();
        "I": op_idle();
        default: begin
          fail($sformatf("operation %s not understood", tag));
          $fatal(1);
        end
      endcase
      done++;
      if (errors > 20) break;
    end
    if (done != ops) fail($sformatf("%0d of %0d operations run", done, ops));
    if (errors == 0) begin
      $display("PASS %s checks=%0d ops=%0d", name, checks, done);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $error("FAIL %s", name);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s watchdog after %0d cycles", name, WATCHDOG_CYCLES);
    $fatal(1);
  end

endmodule
