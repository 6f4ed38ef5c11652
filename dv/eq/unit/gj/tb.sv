module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int MAX_CASES = 256;
  localparam int WATCHDOG = 200000;
  localparam int HOLD_CHECK = 40;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic                valid;
  r_set_t              r;
  logic [LAMBDA_W-1:0] lambda;
  logic                out_valid;
  gj_out_t             gj;

  bcr_eq_gj u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_r     (r),
      .i_lambda(lambda),
      .o_valid (out_valid),
      .o_gj    (gj)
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
  int cases;
  logic [63:0] c_lambda[MAX_CASES];
  logic [63:0] c_r[MAX_CASES][R_CORRS];
  logic [63:0] e_sh0[MAX_CASES];
  logic [63:0] e_ok[MAX_CASES][DIM];
  logic [63:0] e_nb[MAX_CASES][DIM];
  logic [63:0] e_q[MAX_CASES][DIM];
  logic [63:0] e_x[MAX_CASES][DIM][DIM];

  task automatic read_vectors(input string path);
    int fd;
    int got;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL %s cannot open %s", name, path);
    end
    got = $fscanf(fd, "%h", cases);
    if (got != 1 || cases < 1 || cases > MAX_CASES) begin
      $fatal(1, "FAIL %s bad case count in %s", name, path);
    end
    for (int n = 0; n < cases; n++) begin
      got = 0;
      got += $fscanf(fd, "%h", c_lambda[n]);
      for (int k = 0; k < R_CORRS; k++) got += $fscanf(fd, "%h", c_r[n][k]);
      got += $fscanf(fd, "%h", e_sh0[n]);
      for (int i = 0; i < DIM; i++) got += $fscanf(fd, "%h", e_ok[n][i]);
      for (int i = 0; i < DIM; i++) got += $fscanf(fd, "%h", e_nb[n][i]);
      for (int i = 0; i < DIM; i++) got += $fscanf(fd, "%h", e_q[n][i]);
      for (int i = 0; i < DIM; i++) begin
        for (int j = 0; j < DIM; j++) got += $fscanf(fd, "%h", e_x[n][i][j]);
      end
      if (got != 2 + R_CORRS + 3 * DIM + DIM * DIM) begin
        $fatal(1, "FAIL %s short vector file at case %0d", name, n);
      end
    end
    $fclose(fd);
  endtask

  task automatic compare(input int n, input string when);
    int bad;
    bad = 0;
    checks++;
    if (gj.sh0 !== GJ_SHIFT_W'(e_sh0[n])) begin
      fail($sformatf("case %0d %s: sh0 %0d, expected %0d", n, when, gj.sh0, e_sh0[n]));
    end
    for (int i = 0; i < DIM; i++) begin
      checks += 3;
      if (gj.pivot_ok[i] !== e_ok[n][i][0]) begin
        fail($sformatf("case %0d %s: pivot_ok[%0d] %0b", n, when, i, gj.pivot_ok[i]));
      end
      if (gj.nb[i] !== NB_W'(e_nb[n][i])) begin
        fail($sformatf("case %0d %s: nb[%0d] %0d, expected %0d", n, when, i, gj.nb[i],
                       e_nb[n][i]));
      end
      if (gj.q[i] !== RECIP_W'(e_q[n][i])) begin
        fail($sformatf("case %0d %s: q[%0d] %0d, expected %0d", n, when, i, gj.q[i],
                       e_q[n][i]));
      end
      for (int j = 0; j < DIM; j++) begin
        checks++;
        if (gj.x[i][j] !== GJ_W'(e_x[n][i][j])) begin
          bad++;
          if (bad <= 3) begin
            fail($sformatf("case %0d %s: x[%0d][%0d] %0d, expected %0d", n, when, i, j,
                           $signed(gj.x[i][j]), $signed(GJ_W'(e_x[n][i][j]))));
          end
        end
      end
    end
  endtask

  // o_valid pulses against jobs
  int started;
  int finished;
  int start_cycle;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      finished++;
      checks++;
      if (finished != started) begin
        fail($sformatf("o_valid %0d for %0d jobs", finished, started));
      end
      if (cycle - start_cycle > GJ_LAT) begin
        fail($sformatf("latency %0d above %0d", cycle - start_cycle, GJ_LAT));
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // the set is built in a variable and given to the port in one assignment
  task automatic drive(input int n);
    r_set_t value;
    for (int k = 0; k < R_CORRS; k++) begin
      value[k] = R_W'(c_r[n][k]);
    end
    valid <= 1'b1;
    lambda <= LAMBDA_W'(c_lambda[n]);
    r <= value;
    started++;
    start_cycle = cycle;
    @(posedge clk);
    valid <= 1'b0;
    r <= 'x;
    lambda <= 'x;
  endtask

  initial begin
    int gap;
    int waited;
    cycle = 0;
    checks = 0;
    failures = 0;
    started = 0;
    finished = 0;
    valid = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("name=%s", name)) name = "gj";
    if (!$value$plusargs("build=%s", build)) build = ".";
    read_vectors({build, "/vectors.txt"});
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < cases; n++) begin
      drive(n);

      // the previous result holds while this job runs
      if (n > 0) begin
        repeat (HOLD_CHECK) @(posedge clk);
        compare(n - 1, "held");
      end

      waited = 0;
      while (out_valid !== 1'b1) begin
        @(posedge clk);
        waited++;
        if (waited > 2 * GJ_LAT) begin
          $fatal(1, "FAIL %s no o_valid for case %0d", name, n);
        end
      end
      compare(n, "at o_valid");
      gap = $urandom_range(1, 4);
      repeat (gap) @(posedge clk);
      checks++;
      if (out_valid !== 1'b0) fail("second o_valid pulse");
      compare(n, "after o_valid");
    end

    repeat (2 * GJ_LAT) @(posedge clk);
    checks++;
    if (finished != cases) fail($sformatf("%0d results for %0d cases", finished, cases));
    if (failures == 0) begin
      $display("PASS %s checks=%0d cycles=%0d", name, checks, cycle);
    end else begin
      $display("FAIL %s %0d errors", name, failures);
    end
    $finish;
  end

endmodule
