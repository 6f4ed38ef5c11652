module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int MAX_JOBS = 64;
  localparam int WATCHDOG = 2000000;
  localparam int TB_OF_T_MAX = T_MAX / LANES;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // unit
  logic                  job_valid;
  eq_job_t               job;
  logic                  rd_valid;
  beat_t                 rd_data;
  ref_beat_t             rd_ref;
  rd_tag_t               rd_tag;
  logic                  w_valid;
  logic      [EST_W-1:0] w;

  bcr_eq_foe u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_job_valid(job_valid),
      .i_job      (job),
      .i_rd_valid (rd_valid),
      .i_rd_data  (rd_data),
      .i_rd_ref   (rd_ref),
      .i_rd_tag   (rd_tag),
      .o_w_valid  (w_valid),
      .o_w        (w)
  );

  // jobs from the vector file
  string name;
  string build;
  int seed;
  int njobs;
  int j_start[MAX_JOBS];
  int j_t[MAX_JOBS];
  int j_m[MAX_JOBS];
  longint j_c0[MAX_JOBS];
  longint j_w[MAX_JOBS];
  int sample[MAX_JOBS][4][T_MAX];
  int ref_bits[MAX_JOBS][T_MAX];

  int checks;
  int wrong;
  int late;
  int late_worst;
  int errors;
  int next_w;
  bit started[MAX_JOBS];

  function automatic void fail(input string what);
    $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    errors++;
  endfunction

  task automatic load();
    int fd;
    int code;
    int lanes;
    int t_max;
    int m_max;
    longint re;
    longint im;
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $finish;
    end
    code = $fscanf(fd, "%d %d %d %d", lanes, t_max, m_max, njobs);
    if (code != 4 || lanes != LANES || t_max != T_MAX || m_max != EQ_M_MAX || njobs > MAX_JOBS) begin
      $display("FAIL %s vectors for LANES %0d T_MAX %0d M_MAX %0d, build has %0d %0d %0d", name,
               lanes, t_max, m_max, LANES, T_MAX, EQ_M_MAX);
      $finish;
    end
    for (int j = 0; j < njobs; j++) begin
      code = $fscanf(fd, "%d %d %d %d %d", j_start[j], j_t[j], j_m[j], j_c0[j], j_w[j]);
      if (code != 5) begin
        $display("FAIL %s job %0d unreadable", name, j);
        $finish;
      end
      for (int lag = 1; lag <= j_m[j]; lag++) begin
        code = $fscanf(fd, "%d %d", re, im);
        if (code != 2) begin
          $display("FAIL %s lag %0d of job %0d unreadable", name, lag, j);
          $finish;
        end
      end
      for (int k = 0; k < j_t[j]; k++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d",
            sample[j][0][k],
            sample[j][1][k],
            sample[j][2][k],
            sample[j][3][k],
            ref_bits[j][k]
        );
        if (code != 5) begin
          $display("FAIL %s symbol %0d of job %0d unreadable", name, k, j);
          $finish;
        end
      end
    end
    $fclose(fd);
  endtask

  // stream driving, on the falling edge
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic wait_until(input int when);
    while (cycle < when) begin
      next_cycle();
    end
  endtask

  task automatic idle_inputs();
    job_valid = 1'b0;
    job       = eq_job_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    rd_valid  = 1'b0;
    rd_tag    = rd_tag_t'($urandom());
    for (int lane = 0; lane < LANES; lane++) begin
      rd_data.x[lane] = cplx_t'($urandom());
      rd_data.y[lane] = cplx_t'($urandom());
      rd_ref[lane]    = ref_sym_t'($urandom());
    end
  endtask

  task automatic drive_read(input int j, input sweep_kind_e kind, input int sweep, input int beat,
                            input int beats);
    int k;
    rd_valid     = 1'b1;
    rd_tag.kind  = kind;
    rd_tag.sweep = SWEEP_W'(sweep);
    rd_tag.beat  = BEAT_IDX_W'(beat);
    rd_tag.first = beat == 0;
    rd_tag.last  = beat == beats - 1;
    for (int lane = 0; lane < LANES; lane++) begin
      k                 = beat * LANES + lane;
      rd_data.x[lane].i = sym_t'(sample[j][0][k]);
      rd_data.x[lane].q = sym_t'(sample[j][1][k]);
      rd_data.y[lane].i = sym_t'(sample[j][2][k]);
      rd_data.y[lane].q = sym_t'(sample[j][3][k]);
      rd_ref[lane]      = ref_sym_t'(ref_bits[j][k]);
    end
  endtask

  task automatic run_job(input int j);
    int beats;
    int passes;
    int p_start;
    beats  = j_t[j] / LANES;
    passes = (j_m[j] + 1) / 2;
    if (cycle > j_start[j]) begin
      fail($sformatf(
           "job %0d scheduled at cycle %0d, after the stream of the job before", j, j_start[j]));
    end
    wait_until(j_start[j]);
    job_valid  = 1'b1;
    job.cfg.t  = T_W'(j_t[j]);
    job.cfg.m  = EQ_M_W'(j_m[j]);
    job.seq    = EQ_SEQ_W'(j);
    started[j] = 1'b1;
    next_cycle();
    idle_inputs();
    wait_until(j_start[j] + RD_LAT);

    // RF sweeps, the unit takes the first ceil(M/2)
    for (int sweep = 0; sweep < max2(R_SWEEPS, passes); sweep++) begin
      for (int beat = 0; beat < beats; beat++) begin
        drive_read(j, SWEEP_RF, sweep, beat, beats);
        next_cycle();
      end
    end
    idle_inputs();

    // P sweeps, which the unit ignores
    p_start = j_start[j] + RD_LAT + max2(beats * R_SWEEPS, foe_cycles(j_t[j], j_m[j]));
    wait_until(p_start);
    for (int sweep = 0; sweep < NTAPS; sweep++) begin
      for (int beat = 0; beat < beats; beat++) begin
        drive_read(j, SWEEP_P, sweep, beat, beats);
        next_cycle();
      end
    end
    idle_inputs();
  endtask

  // step monitor
  always @(negedge clk) begin
    int deadline;
    if (rst_n && w_valid) begin
      if (next_w >= njobs || !started[next_w]) begin
        fail($sformatf("w %08h with no job waiting for it", w));
      end else begin
        deadline = j_start[next_w] + foe_cycles(j_t[next_w], j_m[next_w]);
        checks++;
        if (w !== EST_W'(j_w[next_w])) begin
          wrong++;
          fail($sformatf(
               "job %0d (T %0d, M %0d, C(0) %0d) w %0d, expected %0d",
               next_w,
               j_t[next_w],
               j_m[next_w],
               j_c0[next_w],
               $signed(
                   w
               ),
               j_w[next_w]
               ));
        end
        checks++;
        if (cycle > deadline) begin
          late++;
          if (cycle - deadline > late_worst) begin
            late_worst = cycle - deadline;
          end
          $display("LATE %s job %0d (T %0d, M %0d) w in cycle %0d, %0d after its bound",
                   name, next_w, j_t[next_w], j_m[next_w], cycle - j_start[next_w],
                   cycle - deadline);
        end
        next_w++;
      end
    end
    if (rst_n && next_w < njobs && started[next_w] && cycle > j_start[next_w]
        + (j_t[next_w] / LANES) * ((j_m[next_w] + 1) / 2) + FOE_LAT + 200) begin
      fail($sformatf("no w for job %0d", next_w));
      next_w++;
    end
    if (cycle > WATCHDOG) begin
      $display("FAIL %s watchdog at cycle %0d, %0d of %0d steps", name, cycle, next_w, njobs);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "foe";
    end
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks = 0;
    wrong = 0;
    late = 0;
    late_worst = 0;
    errors = 0;
    next_w = 0;
    njobs = 0;
    for (int j = 0; j < MAX_JOBS; j++) begin
      started[j] = 1'b0;
    end
    load();

    rst_n = 1'b0;
    idle_inputs();
    repeat (4) next_cycle();
    rst_n = 1'b1;

    for (int j = 0; j < njobs; j++) begin
      run_job(j);
    end
    wait_until(j_start[njobs-1] + acq_cycles(j_t[njobs-1], j_m[njobs-1]) + 300);

    if (next_w != njobs) begin
      fail($sformatf("%0d steps for %0d jobs", next_w, njobs));
    end
    if (checks == 0) begin
      fail("nothing checked");
    end
    if (late > 0) begin
      $display("FAIL %s %0d of %0d steps later than FOE_LAT, worst by %0d cycles, %0d wrong", name,
               late, next_w, late_worst, wrong);
    end else if (errors > 0) begin
      $display("FAIL %s %0d errors, %0d of %0d steps wrong", name, errors, wrong, next_w);
    end else begin
      $display("PASS %s checks=%0d", name, checks);
    end
    $finish;
  end

endmodule
