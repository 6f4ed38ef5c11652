module tb;

  // shapes: flops up to 4,096 bits, tiles above
  localparam int R1W_SHAPES = 9;
  localparam int R1W_DEPTH[R1W_SHAPES] = '{64, 100, 32, 64, 33, 300, 512, 300, 512};
  localparam int R1W_WIDTH[R1W_SHAPES] = '{64, 40, 200, 100, 128, 100, 70, 100, 70};
  localparam int R1W_COPIES[R1W_SHAPES] = '{1, 1, 1, 1, 1, 1, 1, 2, 3};
  localparam int R1P_SHAPES = 4;
  localparam int R1P_DEPTH[R1P_SHAPES] = '{128, 100, 256, 600};
  localparam int R1P_WIDTH[R1P_SHAPES] = '{32, 20, 32, 41};
  localparam int CYCLES_DEFAULT = 20000;
  localparam int WATCHDOG_MARGIN = 1000;

  logic                         clk = 1'b0;
  string                        name;
  string                        shape;
  int unsigned                  seed;
  int                           cycles;
  int                           cycle_count;

  logic        [R1W_SHAPES-1:0] r1w_start;
  logic        [R1W_SHAPES-1:0] r1w_done;
  int                           r1w_checks  [R1W_SHAPES];
  int                           r1w_same    [R1W_SHAPES];
  int                           r1w_errors  [R1W_SHAPES];
  logic        [R1P_SHAPES-1:0] r1p_start;
  logic        [R1P_SHAPES-1:0] r1p_done;
  int                           r1p_checks  [R1P_SHAPES];
  int                           r1p_same    [R1P_SHAPES];
  int                           r1p_errors  [R1P_SHAPES];

  always #5 clk = ~clk;

  for (genvar index = 0; index < R1W_SHAPES; index++) begin : g_r1w
    ram_1r1w_bench #(
        .WIDTH     (R1W_WIDTH[index]),
        .DEPTH     (R1W_DEPTH[index]),
        .ROW_COPIES(R1W_COPIES[index])
    ) u_bench (
        .i_clk   (clk),
        .i_start (r1w_start[index]),
        .i_seed  (seed),
        .i_cycles(cycles),
        .o_done  (r1w_done[index]),
        .o_checks(r1w_checks[index]),
        .o_same  (r1w_same[index]),
        .o_errors(r1w_errors[index])
    );
  end

  for (genvar index = 0; index < R1P_SHAPES; index++) begin : g_r1p
    ram_1p_bench #(
        .WIDTH(R1P_WIDTH[index]),
        .DEPTH(R1P_DEPTH[index])
    ) u_bench (
        .i_clk   (clk),
        .i_start (r1p_start[index]),
        .i_seed  (seed),
        .i_cycles(cycles),
        .o_done  (r1p_done[index]),
        .o_checks(r1p_checks[index]),
        .o_same  (r1p_same[index]),
        .o_errors(r1p_errors[index])
    );
  end

  // watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > cycles + WATCHDOG_MARGIN) begin
      $display("FAIL %s watchdog after %0d cycles", name, cycle_count);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int checks;
    int same;
    int errors;
    bit found;

    r1w_start   = '0;
    r1p_start   = '0;
    cycle_count = 0;
    if (!$value$plusargs("name=%s", name)) name = "ram";
    if (!$value$plusargs("shape=%s", shape)) shape = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = CYCLES_DEFAULT;

    // start the bench of the shape asked for, clear of time 0
    @(negedge clk);
    found = 1'b0;
    for (int index = 0; index < R1W_SHAPES; index++) begin
      string r1w_name;

      r1w_name = $sformatf("1r1w_%0dx%0d", R1W_DEPTH[index], R1W_WIDTH[index]);
      if (R1W_COPIES[index] > 1) r1w_name = $sformatf("%s_c%0d", r1w_name, R1W_COPIES[index]);
      if (shape == r1w_name) begin
        r1w_start[index] = 1'b1;
        found = 1'b1;
      end
    end
    for (int index = 0; index < R1P_SHAPES; index++) begin
      if (shape == $sformatf("1p_%0dx%0d", R1P_DEPTH[index], R1P_WIDTH[index])) begin
        r1p_start[index] = 1'b1;
        found = 1'b1;
      end
    end
    if (!found) begin
      $display("FAIL %s no shape '%s'", name, shape);
      $fatal(1, "bad shape");
    end

    wait ((r1w_start & r1w_done) != 0 || (r1p_start & r1p_done) != 0);

    checks = 0;
    same   = 0;
    errors = 0;
    for (int index = 0; index < R1W_SHAPES; index++) begin
      if (r1w_start[index]) begin
        checks += r1w_checks[index];
        same += r1w_same[index];
        errors += r1w_errors[index];
      end
    end
    for (int index = 0; index < R1P_SHAPES; index++) begin
      if (r1p_start[index]) begin
        checks += r1p_checks[index];
        same += r1p_same[index];
        errors += r1p_errors[index];
      end
    end

    // a run that never met the collision case proves too little
    if (errors != 0 || checks == 0 || same == 0) begin
      $display("FAIL %s shape %s errors=%0d checks=%0d same_address=%0d", name, shape, errors,
               checks, same);
      $fatal(1, "ram check failed");
    end
    $display("PASS %s checks=%0d same_address=%0d shape=%s seed=%0d", name, checks, same, shape,
             seed);
    $finish;
  end

endmodule
