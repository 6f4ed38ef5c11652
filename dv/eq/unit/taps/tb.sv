module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int MAX_CASES = 256;
  localparam int WATCHDOG = 100000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic                 valid;
  gj_out_t              gj;
  p_set_t               p;
  logic [ET_W-1:0]      et;
  logic [EQ_THR_W-1:0]  thr;
  logic                 out_valid;
  tap_set_t             taps;
  logic                 fit_ok;
  logic [QUAL_EQ_W-1:0] quality;

  bcr_eq_taps u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_gj     (gj),
      .i_p      (p),
      .i_et     (et),
      .i_thr    (thr),
      .o_valid  (out_valid),
      .o_taps   (taps),
      .o_fit_ok (fit_ok),
      .o_quality(quality)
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
  gj_out_t c_gj[MAX_CASES];
  p_set_t c_p[MAX_CASES];
  logic [63:0] c_et[MAX_CASES];
  logic [63:0] c_thr[MAX_CASES];
  logic [63:0] e_taps[MAX_CASES][NTAPS_ALL];
  logic [63:0] e_fit[MAX_CASES];
  logic [63:0] e_quality[MAX_CASES];

  task automatic read_vectors(input string path);
    int fd;
    int got;
    logic [63:0] word;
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
      got += $fscanf(fd, "%h", word);
      c_gj[n].sh0 = GJ_SHIFT_W'(word);
      for (int i = 0; i < DIM; i++) begin
        got += $fscanf(fd, "%h", word);
        c_gj[n].pivot_ok[i] = word[0];
      end
      for (int i = 0; i < DIM; i++) begin
        got += $fscanf(fd, "%h", word);
        c_gj[n].nb[i] = NB_W'(word);
      end
      for (int i = 0; i < DIM; i++) begin
        got += $fscanf(fd, "%h", word);
        c_gj[n].q[i] = RECIP_W'(word);
      end
      for (int i = 0; i < DIM; i++) begin
        for (int j = 0; j < DIM; j++) begin
          got += $fscanf(fd, "%h", word);
          c_gj[n].x[i][j] = GJ_W'(word);
        end
      end
      for (int k = 0; k < P_CORRS; k++) begin
        got += $fscanf(fd, "%h", word);
        c_p[n][k] = P_W'(word);
      end
      got += $fscanf(fd, "%h", c_et[n]);
      got += $fscanf(fd, "%h", c_thr[n]);
      for (int k = 0; k < NTAPS_ALL; k++) got += $fscanf(fd, "%h", e_taps[n][k]);
      got += $fscanf(fd, "%h", e_fit[n]);
      got += $fscanf(fd, "%h", e_quality[n]);
      if (got != 1 + 3 * DIM + DIM * DIM + P_CORRS + 2 + NTAPS_ALL + 2) begin
        $fatal(1, "FAIL %s short vector file at case %0d", name, n);
      end
    end
    $fclose(fd);
  endtask

  task automatic compare(input int n, input string when);
    int bad;
    bad = 0;
    for (int k = 0; k < NTAPS_ALL; k++) begin
      checks++;
      if (taps[k] !== W_TAP'(e_taps[n][k])) begin
        bad++;
        if (bad <= 3) begin
          fail($sformatf("case %0d %s: tap %0d is %0d, expected %0d", n, when, k,
                         $signed(taps[k]), $signed(W_TAP'(e_taps[n][k]))));
        end
      end
    end
    checks += 2;
    if (fit_ok !== e_fit[n][0]) begin
      fail($sformatf("case %0d %s: fit_ok %0b, expected %0b", n, when, fit_ok, e_fit[n][0]));
    end
    if (quality !== QUAL_EQ_W'(e_quality[n])) begin
      fail($sformatf("case %0d %s: quality %0d, expected %0d", n, when, quality,
                     e_quality[n]));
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
      if (cycle - start_cycle > W_LAT - 1) begin
        fail($sformatf("latency %0d above %0d", cycle - start_cycle, W_LAT - 1));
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

  task automatic scramble();
    gj  <= {$bits(gj_out_t) / 32 + 1{$urandom}};
    p   <= {$bits(p_set_t) / 32 + 1{$urandom}};
    et  <= ET_W'($urandom);
    thr <= EQ_THR_W'($urandom);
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
    if (!$value$plusargs("name=%s", name)) name = "taps";
    if (!$value$plusargs("build=%s", build)) build = ".";
    read_vectors({build, "/vectors.txt"});
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < cases; n++) begin
      valid <= 1'b1;
      gj <= c_gj[n];
      p <= c_p[n];
      et <= ET_W'(c_et[n]);
      thr <= EQ_THR_W'(c_thr[n]);
      started++;
      start_cycle = cycle;
      @(posedge clk);
      valid <= 1'b0;

      waited = 0;
      while (out_valid !== 1'b1) begin
        @(posedge clk);
        waited++;
        if (waited > 2 * W_LAT) begin
          $fatal(1, "FAIL %s no o_valid for case %0d", name, n);
        end
      end
      compare(n, "at o_valid");

      // the result holds once the inputs are released
      scramble();
      gap = $urandom_range(1, 4);
      repeat (gap) @(posedge clk);
      checks++;
      if (out_valid !== 1'b0) fail("second o_valid pulse");
      compare(n, "after o_valid");
    end

    repeat (2 * W_LAT) @(posedge clk);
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
