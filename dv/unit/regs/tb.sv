module tb;
  import bcr_pkg::*;

  localparam int RESET_CYCLES = 3;
  localparam int TABLE_BUSY_MAX = 3;

  // register map of the interface specification
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_TABLE = 12'h400;
  localparam int RW_REGS = 9;
  localparam logic [11:0] RW_ADDR[RW_REGS] = '{
      12'h008, 12'h00C, 12'h010, 12'h014, 12'h01C, 12'h020, 12'h024, 12'h028, 12'h02C
  };
  localparam logic [31:0] RW_RESET[RW_REGS] = '{
      32'h0010_0200, 32'h0000_0F5C, 32'h0000_0008, 32'h0000_8000, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0
  };
  localparam logic [31:0] ID_VALUE = 32'h4243_5210;

  // settings
  string name;
  int unsigned seed;
  int rounds;

  // dut ports
  logic clk = 1'b0;
  logic rst_n;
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
  cfg_t cfg;
  logic tbl_req;
  tbl_req_t tbl;
  logic tbl_ack;
  logic [31:0] tbl_rdata;
  logic tbl_clear;
  logic [SRCS-1:0] tbl_valid;
  events_t events;
  logic irq;

  bcr_regs dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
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
      .o_cfg      (cfg),
      .o_tbl_req  (tbl_req),
      .o_tbl      (tbl),
      .i_tbl_ack  (tbl_ack),
      .i_tbl_rdata(tbl_rdata),
      .o_tbl_clear(tbl_clear),
      .i_tbl_valid(tbl_valid),
      .i_events   (events),
      .o_irq      (irq)
  );

  always #5 clk = !clk;

  // source table, acknowledged a cycle after the request at the earliest, as bcr_solve does,
  // and after up to busy_max cycles more in which the hardware holds it
  logic [31:0] table_mem[SRCS] = '{default: '0};
  logic ack_r;
  logic [31:0] rdata_r;
  int busy_max = 0;
  int busy_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_r <= 1'b0;
    end else if (ack_r) begin
      ack_r <= 1'b0;
      busy_left <= $urandom_range(0, busy_max);
    end else if (tbl_req && busy_left > 0) begin
      busy_left <= busy_left - 1;
    end else if (tbl_req) begin
      ack_r   <= 1'b1;
      rdata_r <= table_mem[tbl.idx];
      if (tbl.we) table_mem[tbl.idx] <= tbl.wdata;
    end
  end

  assign tbl_ack   = ack_r;
  assign tbl_rdata = ack_r ? rdata_r : '0;

  // expected register contents
  logic [31:0] model[RW_REGS];
  int checks;
  int errors;
  int cycle;
  int held_resets;
  int setup_resets;

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s cycle %0d: %s", name, cycle, msg);
    end
  endfunction

  function automatic void model_reset();
    for (int index = 0; index < RW_REGS; index++) model[index] = RW_RESET[index];
  endfunction

  // a legal value for each read-write register
  function automatic logic [31:0] legal_value(input int index);
    case (index)
      0: return 32'(64 * (4 + $urandom_range(0, 12))) | (32'($urandom_range(1, 16)) << 16);
      1: return 32'($urandom_range(0, 16'hffff));
      2: return 32'($urandom_range(4, 16));
      3: return 32'($urandom_range(0, 15)) | (32'($urandom_range(0, 255)) << 8);
      4: return 32'($urandom_range(0, 255));
      default: return $urandom();
    endcase
  endfunction

  // one cycle: inputs driven after the edge, outputs read before the next
  task automatic next_cycle();
    @(posedge clk);
    cycle++;
    #1;
  endtask

  task automatic settle();
    @(negedge clk);
    if (!rst_n) check(!pready, "o_pready high in reset");
  endtask

  // One access. reset_at counts the cycles from the setup phase (0) to the first cycle of a
  // reset that the request is held across, and -1 asks for none. A reset before the setup
  // phase ends in the cycle before it, so the setup phase is the last cycle of the reset.
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, input int reset_at, output logic [31:0] rdata,
                        output logic error, output int waits);
    int phase;
    int reset_left;
    bit seen_reset;
    phase = 0;
    reset_left = 0;
    seen_reset = 0;
    waits = 0;
    if (reset_at == 0) begin
      rst_n = 1'b0;
      model_reset();
      settle();
      next_cycle();
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom());
    rst_n = !(reset_at == 0);
    forever begin
      settle();
      if (phase > 0 && rst_n && pready) break;
      if (phase > 0 && rst_n) waits++;
      check(phase < 64, "access never completed");
      if (phase >= 64) return;
      next_cycle();
      phase++;
      penable = 1'b1;
      if (reset_at > 0 && phase == reset_at) begin
        reset_left = RESET_CYCLES;
        seen_reset = 1;
      end
      if (reset_left > 0) begin
        rst_n = 1'b0;
        reset_left--;
      end else begin
        rst_n = 1'b1;
      end
      if (!rst_n) begin
        model_reset();
        waits = 0;
      end
    end
    rdata = prdata;
    error = pslverr;
    if (write && !pslverr) begin
      for (int index = 0; index < RW_REGS; index++) begin
        if (addr == RW_ADDR[index]) model[index] = data;
      end
    end
    if (seen_reset) held_resets++;
    if (reset_at == 0) setup_resets++;
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = $urandom();
    paddr = 12'($urandom());
    pwdata = $urandom();
    pstrb = 4'($urandom());
  endtask

  // o_tbl_clear comes only with a completed write of CTRL bit 1, or in reset
  always @(negedge clk) begin
    if (rst_n && tbl_clear) begin
      check(psel && penable && pready && pwrite && paddr[11:2] == ADDR_CTRL[11:2] && pwdata[1]
                && !pslverr, "o_tbl_clear without a completed CTRL write of bit 1");
    end
  end

  task automatic round();
    int index;
    int reset_at;
    logic [31:0] rdata;
    logic [31:0] value;
    logic error;
    int waits;
    int entry;
    logic [3:0] strb;

    // held across a reset: none, from the setup phase, or from an access cycle
    case ($urandom_range(0, 3))
      0: reset_at = 0;
      1: reset_at = $urandom_range(1, 2);
      default: reset_at = -1;
    endcase

    case ($urandom_range(0, 5))
      0, 1: begin
        index = $urandom_range(0, RW_REGS - 1);
        value = legal_value(index);
        access(1, RW_ADDR[index], value, 4'hf, reset_at, rdata, error, waits);
        check(!error, $sformatf("write of 0x%03h refused", RW_ADDR[index]));
        check(waits == 0, $sformatf("write of 0x%03h waited %0d cycles", RW_ADDR[index], waits));
        access(0, RW_ADDR[index], 0, 4'h0, -1, rdata, error, waits);
        check(!error && waits == 0 && rdata == model[index], $sformatf(
              "read of 0x%03h gave 0x%08h (pslverr %b, %0d waits), expected 0x%08h",
              RW_ADDR[index], rdata, error, waits, model[index]));
      end
      2: begin
        index = $urandom_range(0, RW_REGS - 1);
        access(0, RW_ADDR[index], 0, 4'h0, reset_at, rdata, error, waits);
        check(!error && waits == 0 && rdata == model[index], $sformatf(
              "read of 0x%03h gave 0x%08h (pslverr %b, %0d waits), expected 0x%08h",
              RW_ADDR[index], rdata, error, waits, model[index]));
      end
      3: begin
        access(0, ADDR_ID, 0, 4'h0, reset_at, rdata, error, waits);
        check(!error && waits == 0 && rdata == ID_VALUE,
              $sformatf("read of ID gave 0x%08h (pslverr %b, %0d waits)", rdata, error, waits));
      end
      4: begin
        entry = $urandom_range(0, SRCS - 1);
        value = $urandom();
        busy_max = $urandom_range(0, TABLE_BUSY_MAX);
        access(1, ADDR_TABLE + 12'(4 * entry), value, 4'hf, reset_at, rdata, error, waits);
        check(!error && waits >= 1, $sformatf(
              "table write of entry %0d: pslverr %b, %0d waits", entry, error, waits));
        access(0, ADDR_TABLE + 12'(4 * entry), 0, 4'h0, -1, rdata, error, waits);
        check(!error && waits >= 1 && rdata == value, $sformatf(
              "table read of entry %0d gave 0x%08h (pslverr %b, %0d waits), expected 0x%08h",
              entry, rdata, error, waits, value));
      end
      default: begin
        // a refused table write takes no wait state
        entry = $urandom_range(0, SRCS - 1);
        strb = 4'($urandom_range(0, 14));
        access(1, ADDR_TABLE + 12'(4 * entry), $urandom(), strb, reset_at, rdata, error, waits);
        check(error && waits == 0, $sformatf(
              "table write of entry %0d with strobes %h: pslverr %b, %0d waits", entry, strb,
              error, waits));
        access(1, ADDR_CTRL, 32'($urandom_range(0, 3)), 4'hf, -1, rdata, error, waits);
        check(!error && waits == 0, $sformatf("CTRL write: pslverr %b, %0d waits", error, waits));
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    void'($urandom(seed));

    checks = 0;
    errors = 0;
    cycle = 0;
    held_resets = 0;
    setup_resets = 0;
    model_reset();

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tbl_valid = '0;
    events = '0;
    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;
    next_cycle();

    for (int index = 0; index < rounds; index++) begin
      round();
      repeat ($urandom_range(0, 2)) next_cycle();
    end

    $display("%s: %0d rounds, %0d accesses held across a reset, %0d set up in a reset", name,
             rounds, held_resets, setup_resets);
    check(held_resets > 0 && setup_resets > 0, "no access met a reset");
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1, "regs test failed");
    end
  end

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("rounds=%d", limit)) limit = 200;
    limit = limit * 200 + 1000;
    repeat (limit) @(posedge clk);
    $display("FAIL %s watchdog after %0d cycles", name, limit);
    $fatal(1, "watchdog");
  end

endmodule
