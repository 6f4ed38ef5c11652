module tb;
  import bcr_pkg::*;
  import bcr_tr_pkg::*;

  localparam int WATCHDOG = 200000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // unit
  logic                          dl_valid;
  tr_beat_t                      dl_beat;
  logic      [TR_BEAT_IDX_W-1:0] dl_idx;
  logic                          desc_valid;
  tr_desc_t                      desc;
  logic                          desc_pop;
  logic                          phase_valid;
  tr_phase_t                     phase;
  logic                          phase_pop;
  logic                          out_valid;
  beat_t                         out_beat;
  tr_side_t                      out_side;

  bcr_tr_interp u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dl_valid   (dl_valid),
      .i_dl_beat    (dl_beat),
      .i_dl_idx     (dl_idx),
      .i_desc_valid (desc_valid),
      .i_desc       (desc),
      .o_desc_pop   (desc_pop),
      .i_phase_valid(phase_valid),
      .i_phase      (phase),
      .o_phase_pop  (phase_pop),
      .o_valid      (out_valid),
      .o_beat       (out_beat),
      .o_side       (out_side)
  );

  string name;
  string build;
  int fd;
  int ncycles;
  int checks;
  int errors;
  int beats_out;

  // expected in the current cycle
  logic exp_phase_pop;
  logic exp_desc_pop;
  logic exp_valid;
  tr_side_t exp_side;
  beat_t exp_beat;

  function automatic void fail(input string what);
    if (errors < 20) begin
      $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    end
    errors++;
  endfunction

  task automatic read_cycle(input int index);
    int code;
    int values[20];
    longint metric;
    longint exp_metric;
    int wanted[19];
    logic [TR_BEAT_W-1:0] beat_word;
    logic [BEAT_W-1:0] exp_word;
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6],
        values[7],
        values[8],
        values[9],
        values[10]
    );
    code += $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        metric,
        values[12],
        values[13],
        values[14],
        values[15],
        values[16],
        values[17],
        values[18],
        values[19]
    );
    code += $fscanf(fd, " %h", beat_word);
    if (code != 21) begin
      $display("FAIL %s stimulus of cycle %0d unreadable", name, index);
      $finish;
    end
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        wanted[0],
        wanted[1],
        wanted[2],
        wanted[3],
        wanted[4],
        wanted[5],
        wanted[6],
        wanted[7],
        wanted[8],
        wanted[9],
        wanted[10],
        wanted[11]
    );
    code += $fscanf(
        fd,
        "%d %d %d %d %d %d %d",
        exp_metric,
        wanted[13],
        wanted[14],
        wanted[15],
        wanted[16],
        wanted[17],
        wanted[18]
    );
    code += $fscanf(fd, " %h", exp_word);
    if (code != 20) begin
      $display("FAIL %s expected values of cycle %0d unreadable", name, index);
      $finish;
    end

    rst_n                = values[0][0];
    dl_valid             = values[1][0];
    dl_idx               = TR_BEAT_IDX_W'(values[2]);
    desc_valid           = values[3][0];
    desc.first_out       = TR_BEAT_IDX_W'(values[4]);
    desc.len             = TR_LEN_W'(values[5]);
    desc.rec.seq         = TR_SEQ_W'(values[6]);
    desc.rec.src         = SRC_W'(values[7]);
    desc.rec.found       = values[8][0];
    desc.rec.offset      = TR_OFF_W'(values[9]);
    desc.rec.phase       = TR_PHI_FRAC'(values[10]);
    desc.rec.metric      = TR_MET_W'(metric);
    desc.rec.energy      = TR_E_W'(values[12]);
    desc.rec.gain        = TR_G_W'(values[13]);
    phase_valid          = values[14][0];
    phase.shift          = TR_SHIFT_W'(values[15]);
    phase.phase          = TR_PH_W'(values[16]);
    phase.drift          = TR_PHI_W'(values[17]);
    phase.limit          = values[18][0];
    phase.last           = values[19][0];
    dl_beat              = tr_beat_t'(beat_word);

    exp_phase_pop        = wanted[0][0];
    exp_desc_pop         = wanted[1][0];
    exp_valid            = wanted[2][0];
    exp_side.first       = wanted[3][0];
    exp_side.last        = wanted[4][0];
    exp_side.lanes       = LANE_CNT_W'(wanted[5]);
    exp_side.src         = SRC_W'(wanted[6]);
    exp_side.srec.seq    = TR_SEQ_W'(wanted[7]);
    exp_side.srec.src    = SRC_W'(wanted[8]);
    exp_side.srec.found  = wanted[9][0];
    exp_side.srec.offset = TR_OFF_W'(wanted[10]);
    exp_side.srec.phase  = TR_PHI_FRAC'(wanted[11]);
    exp_side.srec.metric = TR_MET_W'(exp_metric);
    exp_side.srec.energy = TR_E_W'(wanted[13]);
    exp_side.srec.gain   = TR_G_W'(wanted[14]);
    exp_side.erec.seq    = TR_SEQ_W'(wanted[15]);
    exp_side.erec.src    = SRC_W'(wanted[16]);
    exp_side.erec.drift  = TR_PHI_W'(wanted[17]);
    exp_side.erec.limit  = wanted[18][0];
    exp_beat             = beat_t'(exp_word);
  endtask

  task automatic check_cycle();
    checks++;
    if (phase_pop !== exp_phase_pop) begin
      fail($sformatf("phase pop %b, expected %b", phase_pop, exp_phase_pop));
    end
    checks++;
    if (desc_pop !== exp_desc_pop) begin
      fail($sformatf("descriptor pop %b, expected %b", desc_pop, exp_desc_pop));
    end
    checks++;
    if (out_valid !== exp_valid) begin
      fail($sformatf("valid %b, expected %b", out_valid, exp_valid));
    end
    checks++;
    if (out_side !== exp_side) begin
      fail($sformatf(
           "side first %b last %b lanes %0d src %0d, expected %b %b %0d %0d",
           out_side.first,
           out_side.last,
           out_side.lanes,
           out_side.src,
           exp_side.first,
           exp_side.last,
           exp_side.lanes,
           exp_side.src
           ));
      if (out_side.srec !== exp_side.srec) begin
        fail($sformatf("start record %h, expected %h", out_side.srec, exp_side.srec));
      end
      if (out_side.erec !== exp_side.erec) begin
        fail($sformatf("end record %h, expected %h", out_side.erec, exp_side.erec));
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      cplx_t got_x;
      cplx_t got_y;
      cplx_t want_x;
      cplx_t want_y;
      got_x  = out_beat.x[lane];
      got_y  = out_beat.y[lane];
      want_x = exp_beat.x[lane];
      want_y = exp_beat.y[lane];
      checks += 4;
      if (got_x !== want_x || got_y !== want_y) begin
        fail($sformatf(
             "lane %0d x %0d %0d y %0d %0d, expected %0d %0d %0d %0d",
             lane,
             int'(got_x.i),
             int'(got_x.q),
             int'(got_y.i),
             int'(got_y.q),
             int'(want_x.i),
             int'(want_x.q),
             int'(want_y.i),
             int'(want_y.q)
             ));
      end
    end
    if (out_valid === 1'b1) begin
      beats_out++;
    end
  endtask

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $finish;
    end
  end

  initial begin
    int lanes;
    int d;
    int code;
    if (!$value$plusargs("name=%s", name)) begin
      name = "interp";
    end
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    rst_n = 1'b0;
    dl_valid = 1'b0;
    desc_valid = 1'b0;
    phase_valid = 1'b0;
    checks = 0;
    errors = 0;
    beats_out = 0;
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $finish;
    end
    code = $fscanf(fd, "%d %d %d", lanes, d, ncycles);
    if (code != 3 || lanes != LANES || d != TR_D) begin
      $display("FAIL %s vectors for LANES %0d TR_D %0d, build has %0d %0d", name, lanes, d, LANES,
               TR_D);
      $finish;
    end

    // inputs change on the falling edge, outputs are sampled before the rising one
    for (int index = 0; index < ncycles; index++) begin
      @(negedge clk);
      read_cycle(index);
      @(posedge clk);
      check_cycle();
    end
    $fclose(fd);

    if (beats_out == 0) begin
      fail("no output beat");
    end
    if (errors > 0) begin
      $display("FAIL %s %0d errors in %0d checks", name, errors, checks);
    end else begin
      $display("PASS %s checks=%0d beats=%0d", name, checks, beats_out);
    end
    $finish;
  end

endmodule
