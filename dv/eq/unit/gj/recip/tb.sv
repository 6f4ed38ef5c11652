module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int MAX_VALUES = 1 << GJ_W;
  localparam int LATENCY = 9;
  localparam int WATCHDOG = MAX_VALUES + 1000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic               valid;
  gj_m_t              d;
  logic               out_valid;
  logic               ok;
  logic [NB_W-1:0]    nb;
  logic [RECIP_W-1:0] q;

  bcr_eq_gj_recip u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_d    (d),
      .o_valid(out_valid),
      .o_ok   (ok),
      .o_nb   (nb),
      .o_q    (q)
  );

  string name;
  string build;
  int checks;
  int failures;
  int cycle;

  task automatic fail(input string what);
    failures++;
    $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    $error("%s", what);
    if (failures > 10) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  // vectors
  int values;
  logic [31:0] v_d[MAX_VALUES];
  logic [31:0] v_ok[MAX_VALUES];
  logic [31:0] v_nb[MAX_VALUES];
  logic [31:0] v_q[MAX_VALUES];

  task automatic read_vectors(input string path);
    int fd;
    int got;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL %s cannot open %s", name, path);
    end
    got = $fscanf(fd, "%h", values);
    if (got != 1 || values < 1 || values > MAX_VALUES) begin
      $fatal(1, "FAIL %s bad value count in %s", name, path);
    end
    for (int n = 0; n < values; n++) begin
      got = $fscanf(fd, "%h %h %h %h", v_d[n], v_ok[n], v_nb[n], v_q[n]);
      if (got != 4) begin
        $fatal(1, "FAIL %s short vector file at line %0d", name, n + 2);
      end
    end
    $fclose(fd);
  endtask

  // one value a cycle, each result checked LATENCY cycles later
  int sent;
  int received;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n && out_valid) begin
      checks += 3;
      if (received >= sent) begin
        fail("o_valid without a value");
      end else begin
        if (ok !== v_ok[received][0]) begin
          fail($sformatf("d %0d: ok %0b", $signed(GJ_W'(v_d[received])), ok));
        end
        if (nb !== NB_W'(v_nb[received])) begin
          fail($sformatf("d %0d: nb %0d, expected %0d", $signed(GJ_W'(v_d[received])), nb,
                         v_nb[received]));
        end
        if (q !== RECIP_W'(v_q[received])) begin
          fail($sformatf("d %0d: q %0d, expected %0d", $signed(GJ_W'(v_d[received])), q,
                         v_q[received]));
        end
      end
      received <= received + 1;
    end
  end

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    sent = 0;
    received = 0;
    valid = 1'b0;
    d = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("name=%s", name)) name = "recip";
    if (!$value$plusargs("build=%s", build)) build = ".";
    read_vectors({build, "/vectors.txt"});
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < values; n++) begin
      valid <= 1'b1;
      d <= GJ_W'(v_d[n]);
      sent++;
      @(posedge clk);
    end
    valid <= 1'b0;

    repeat (2 * LATENCY) @(posedge clk);
    checks++;
    if (received != values) fail($sformatf("%0d results for %0d values", received, values));
    if (failures == 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s %0d errors", name, failures);
    end
    $finish;
  end

endmodule
