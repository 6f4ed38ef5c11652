module tb_chain_apb #(
    parameter string       FILE        = "apb.txt",
    parameter bit          CR          = 0,
    parameter int          RESET_CYCLES = 4,
    parameter logic [11:0] TABLE_FIRST = 12'h000,
    parameter logic [11:0] TABLE_LAST  = 12'h000,
    parameter int          TABLE_WAIT  = 0,
    parameter int          WAIT_MAX    = 64
) (
    input  logic        i_clk,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic        i_pready,
    input  logic [31:0] i_prdata,
    input  logic        i_pslverr,
    output int          o_count,
    output bit          o_busy,
    output int          o_left
);

  typedef struct {
    int cycle;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    bit err;
    bit rdata_any;
    logic [31:0] rdata;
    int line;
  } op_t;

  typedef enum int {
    IDLE,
    SETUP,
    ACCESS
  } phase_e;

  op_t ops[$];
  int next = 0;
  phase_e phase = IDLE;
  int waited = 0;
  int cycle = -RESET_CYCLES;

  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  int done_count = 0;
  bit busy = 0;
  int left = 0;

  assign o_psel = psel;
  assign o_penable = penable;
  assign o_pwrite = pwrite;
  assign o_paddr = paddr;
  assign o_pwdata = pwdata;
  assign o_pstrb = pstrb;
  assign o_pprot = '0;
  assign o_count = done_count;
  assign o_busy = busy;
  assign o_left = left;

  function automatic void fail(input string msg);
    if (CR) begin
      tb_pkg::error($sformatf("%s, %s", FILE, msg));
    end else begin
      tb_eq_pkg::error($sformatf("%s, %s", FILE, msg));
    end
  endfunction

  function automatic void count();
    if (CR) begin
      tb_pkg::count();
    end else begin
      tb_eq_pkg::count();
    end
  endfunction

  // lines of: cycle write addr data pslverr rdata|x
  initial begin : load
    string build;
    string line;
    string rdata_text;
    int fd;
    int line_no;
    int items;
    int prev;
    op_t op;
    if (!$value$plusargs("build=%s", build)) begin
      $display("FAIL %s: no +build=<dir>", FILE);
      $fatal(1, "testbench setup failed");
    end
    fd = $fopen({build, "/", FILE}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s/%s", build, FILE);
      $fatal(1, "testbench setup failed");
    end
    line_no = 0;
    prev = -1;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      if (line.len() <= 1) continue;
      items = $sscanf(line, "%d %d %h %h %d %s", op.cycle, op.write, op.addr, op.data, op.err,
                      rdata_text);
      if (items != 6 || op.cycle <= prev) begin
        $display("FAIL %s line %0d cannot be read", FILE, line_no);
        $fatal(1, "testbench setup failed");
      end
      op.rdata_any = rdata_text == "x";
      op.rdata = '0;
      if (!op.rdata_any && $sscanf(rdata_text, "%h", op.rdata) != 1) begin
        $display("FAIL %s line %0d cannot be read", FILE, line_no);
        $fatal(1, "testbench setup failed");
      end
      op.line = line_no;
      prev = op.cycle;
      ops.push_back(op);
    end
    $fclose(fd);
  end

  function automatic string text(input op_t op);
    return $sformatf("line %0d (%s 0x%03h)", op.line, op.write ? "write" : "read", op.addr);
  endfunction

  function automatic void sample();
    op_t op;
    int limit;
    if (phase == SETUP) begin
      phase = ACCESS;
      return;
    end
    if (phase != ACCESS) return;
    op = ops[next];
    limit = (op.addr >= TABLE_FIRST && op.addr <= TABLE_LAST) ? TABLE_WAIT : 0;
    if (i_pready !== 1'b1) begin
      waited++;
      if (waited == limit + 1) begin
        fail($sformatf("cycle %0d: %s, o_pready low for %0d cycles", cycle, text(op), waited));
      end
      if (waited > WAIT_MAX) begin
        phase = IDLE;
        next++;
      end
      return;
    end
    count();
    done_count++;
    if (i_pslverr !== op.err) begin
      fail($sformatf("cycle %0d: %s pslverr %b, expected %b", cycle, text(op), i_pslverr, op.err));
    end
    if (!op.write && !op.rdata_any && i_prdata !== op.rdata) begin
      fail($sformatf("cycle %0d: %s read 0x%08h, expected 0x%08h", cycle, text(op), i_prdata,
                     op.rdata));
    end
    phase = IDLE;
    next++;
  endfunction

  function automatic void drive();
    op_t op;
    if (phase == ACCESS) begin
      penable <= 1'b1;
      return;
    end
    if (next >= ops.size() || ops[next].cycle > cycle) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      pstrb <= '0;
      return;
    end
    op = ops[next];

    // the model fixed the access phase, so a late start makes its expected values void
    if (op.cycle < cycle) begin
      fail($sformatf("cycle %0d: %s could not start in its cycle %0d", cycle, text(op), op.cycle));
    end
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= op.write;
    paddr <= op.addr;
    pwdata <= op.write ? op.data : '0;
    pstrb <= op.write ? 4'hf : 4'h0;
    phase = SETUP;
    waited = 0;
  endfunction

  always @(posedge i_clk) begin
    if (cycle >= 0) begin
      sample();
    end
    cycle++;
    drive();
    busy <= phase != IDLE;
    left <= ops.size() - next;
  end

endmodule
