module tb;
  import bcr_pkg::*;
  import bcr_tr_pkg::*;

  localparam int MAX_SEGS = 4;
  localparam int MAX_BEATS = 1600;
  localparam int MAX_DECS = 64;
  localparam int MAX_ENTRIES = 2048;
  localparam int WATCHDOG = 40000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // unit
  logic                          beat_valid;
  tr_beat_t                      beat;
  logic      [TR_BEAT_IDX_W-1:0] beat_idx;
  logic                          dec_valid;
  tr_dec_t                       dec;
  logic                          desc_valid;
  tr_desc_t                      desc;
  logic                          desc_pop;
  logic                          phase_valid;
  tr_phase_t                     phase;
  logic                          phase_pop;

  bcr_tr_timing u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .i_beat_idx   (beat_idx),
      .i_dec_valid  (dec_valid),
      .i_dec        (dec),
      .o_desc_valid (desc_valid),
      .o_desc       (desc),
      .i_desc_pop   (desc_pop),
      .o_phase_valid(phase_valid),
      .o_phase      (phase),
      .i_phase_pop  (phase_pop)
  );

  // vectors
  string name;
  string build;
  int seed;
  bit greedy;
  int nsegs;
  int seg_reset[MAX_SEGS];
  int seg_beats[MAX_SEGS];
  int seg_cut[MAX_SEGS];
  int seg_ndec[MAX_SEGS];
  int seg_nburst[MAX_SEGS];
  int seg_nentry[MAX_SEGS];
  int sample[MAX_SEGS][MAX_BEATS][TR_SPB][4];
  longint dec_field[MAX_SEGS][MAX_DECS][13];
  longint desc_field[MAX_SEGS][MAX_DECS][12];
  int entry_field[MAX_SEGS][MAX_ENTRIES][5];
  int entry_beat[MAX_SEGS][MAX_ENTRIES];
  int entry_burst[MAX_SEGS][MAX_ENTRIES];

  // checking state of the running segment
  int seg;
  int seg_start;
  bit running;
  int pushes;
  int desc_pushes;
  int pops;
  int desc_pops;
  int checks;
  int errors;

  function automatic void fail(input string what);
    $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    errors++;
  endfunction

  task automatic load();
    int fd;
    int code;
    int lanes;
    int d;
    int w_max;
    int entry;
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $finish;
    end
    code = $fscanf(fd, "%d %d %d %d", lanes, d, w_max, nsegs);
    if (code != 4 || lanes != LANES || d != TR_D || w_max != TR_W_MAX || nsegs > MAX_SEGS) begin
      $display("FAIL %s vectors for LANES %0d D %0d W_MAX %0d, build has %0d %0d %0d", name, lanes,
               d, w_max, LANES, TR_D, TR_W_MAX);
      $finish;
    end
    for (int s = 0; s < nsegs; s++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          seg_reset[s],
          seg_beats[s],
          seg_cut[s],
          seg_ndec[s],
          seg_nburst[s],
          seg_nentry[s]
      );
      if (code != 6 || seg_beats[s] > MAX_BEATS || seg_ndec[s] > MAX_DECS ||
          seg_nentry[s] > MAX_ENTRIES) begin
        $display("FAIL %s segment %0d header unreadable or too large", name, s);
        $finish;
      end
      for (int b = 0; b < seg_beats[s]; b++) begin
        for (int n = 0; n < TR_SPB; n++) begin
          code = $fscanf(
              fd,
              "%d %d %d %d",
              sample[s][b][n][0],
              sample[s][b][n][1],
              sample[s][b][n][2],
              sample[s][b][n][3]
          );
          if (code != 4) begin
            $display("FAIL %s sample %0d of beat %0d unreadable", name, n, b);
            $finish;
          end
        end
      end
      for (int k = 0; k < seg_ndec[s]; k++) begin
        for (int f = 0; f < 13; f++) begin
          code = $fscanf(fd, "%d", dec_field[s][k][f]);
          if (code != 1) begin
            $display("FAIL %s decision %0d unreadable", name, k);
            $finish;
          end
        end
      end
      entry = 0;
      for (int k = 0; k < seg_nburst[s]; k++) begin
        for (int f = 0; f < 12; f++) begin
          code = $fscanf(fd, "%d", desc_field[s][k][f]);
          if (code != 1) begin
            $display("FAIL %s descriptor %0d unreadable", name, k);
            $finish;
          end
        end
        for (int j = 0; j < desc_field[s][k][11]; j++) begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d",
              entry_field[s][entry][0],
              entry_field[s][entry][1],
              entry_field[s][entry][2],
              entry_field[s][entry][3],
              entry_field[s][entry][4]
          );
          if (code != 5) begin
            $display("FAIL %s phase entry %0d unreadable", name, entry);
            $finish;
          end
          entry_beat[s][entry]  = int'(desc_field[s][k][10]) + j;
          entry_burst[s][entry] = k;
          entry++;
        end
      end
      if (entry != seg_nentry[s]) begin
        $display("FAIL %s segment %0d holds %0d phase entries, header says %0d", name, s, entry,
                 seg_nentry[s]);
        $finish;
      end
    end
    $fclose(fd);
  endtask

  function automatic tr_phase_t expected_phase(input int s, input int k);
    tr_phase_t e;
    e.shift = TR_SHIFT_W'(entry_field[s][k][0]);
    e.phase = TR_PH_W'(entry_field[s][k][1]);
    e.drift = TR_PHI_W'(entry_field[s][k][2]);
    e.limit = entry_field[s][k][3] != 0;
    e.last  = entry_field[s][k][4] != 0;
    return e;
  endfunction

  function automatic tr_desc_t expected_desc(input int s, input int k);
    tr_desc_t e;
    e.rec.seq    = TR_SEQ_W'(desc_field[s][k][0]);
    e.rec.src    = SRC_W'(desc_field[s][k][1]);
    e.rec.found  = desc_field[s][k][2] != 0;
    e.rec.offset = TR_OFF_W'(desc_field[s][k][3]);
    e.rec.phase  = TR_PHI_FRAC'(desc_field[s][k][4]);
    e.rec.metric = TR_MET_W'(desc_field[s][k][5]);
    e.rec.energy = TR_E_W'(desc_field[s][k][6]);
    e.rec.gain   = TR_G_W'(desc_field[s][k][7]);
    e.first_out  = TR_BEAT_IDX_W'(desc_field[s][k][8]);
    e.len        = TR_LEN_W'(desc_field[s][k][9]);
    return e;
  endfunction

  // cycle of the segment, counted from the first cycle out of reset
  function automatic int rel();
    return cycle - seg_start;
  endfunction

  // a phase entry pops with its output beat, TR_DL_CYCLES after input beat g_j
  function automatic int pop_cycle(input int s, input int k);
    int burst;
    int j;
    burst = entry_burst[s][k];
    j = entry_beat[s][k] - int'(desc_field[s][burst][10]);
    return int'(desc_field[s][burst][8]) + j + TR_DL_CYCLES;
  endfunction

  task automatic idle_inputs();
    beat_valid = 1'b0;
    beat_idx   = TR_BEAT_IDX_W'($urandom());
    for (int n = 0; n < TR_SPB; n++) begin
      beat.x[n] = cplx_t'($urandom());
      beat.y[n] = cplx_t'($urandom());
    end
    dec_valid = 1'b0;
    dec = tr_dec_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    desc_pop = 1'b0;
    phase_pop = 1'b0;
  endtask

  task automatic drive_beat(input int s, input int b);
    beat_valid = 1'b1;
    beat_idx   = TR_BEAT_IDX_W'(b);
    for (int n = 0; n < TR_SPB; n++) begin
      beat.x[n].i = sym_t'(sample[s][b][n][0]);
      beat.x[n].q = sym_t'(sample[s][b][n][1]);
      beat.y[n].i = sym_t'(sample[s][b][n][2]);
      beat.y[n].q = sym_t'(sample[s][b][n][3]);
    end
  endtask

  task automatic drive_dec(input int s, input int k);
    dec_valid       = 1'b1;
    dec             = '0;
    dec.seq         = TR_SEQ_W'(dec_field[s][k][1]);
    dec.grant.src   = SRC_W'(dec_field[s][k][2]);
    dec.grant.start = TR_TS_W'(dec_field[s][k][3]);
    dec.grant.len   = TR_LEN_W'(dec_field[s][k][4]);
    dec.grant.half  = TR_HW_W'(dec_field[s][k][5]);
    dec.found       = dec_field[s][k][6] != 0;
    dec.peak        = TR_SAMPLE_W'(dec_field[s][k][7]);
    dec.fine        = TR_FINE_W'(dec_field[s][k][8]);
    dec.metric      = TR_MET_W'(dec_field[s][k][9]);
    dec.energy      = TR_E_W'(dec_field[s][k][10]);
    dec.half        = TR_H_W'(dec_field[s][k][11]);
    dec.level       = TR_LEVEL_W'(dec_field[s][k][12]);
    dec.last_beat   = TR_BEAT_IDX_W'($urandom());
  endtask

  // pushes into the queues, checked against their deadlines
  always @(negedge clk) begin
    int deadline;
    if (rst_n && running) begin
      if (u_dut.phase_push) begin
        if (pushes >= seg_nentry[seg]) begin
          fail($sformatf("phase entry %0d pushed, %0d expected", pushes, seg_nentry[seg]));
        end else begin
          deadline = entry_beat[seg][pushes] + TR_ENGINE_LAG + TR_ENGINE_PIPE;
          checks++;
          if (rel() + 1 > deadline) begin
            fail($sformatf(
                 "phase entry of beat %0d in the queue in cycle %0d, deadline %0d",
                 entry_beat[seg][pushes],
                 rel() + 1,
                 deadline
                 ));
          end
        end
        pushes++;
      end
      if (u_dut.desc_push) begin
        if (desc_pushes >= seg_nburst[seg]) begin
          fail($sformatf("descriptor %0d pushed, %0d expected", desc_pushes, seg_nburst[seg]));
        end else begin
          deadline = int'(desc_field[seg][desc_pushes][10]) + TR_ENGINE_LAG + TR_ENGINE_PIPE;
          checks++;
          if (rel() + 1 > deadline) begin
            fail($sformatf(
                 "descriptor of burst %0d in the queue in cycle %0d, deadline %0d",
                 desc_pushes,
                 rel() + 1,
                 deadline
                 ));
          end
        end
        desc_pushes++;
      end
    end
    if (cycle > WATCHDOG) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $finish;
    end
  end

  // pops as the interpolator makes them, or greedy ones, with every value checked
  task automatic pop_if_due();
    tr_phase_t want;
    tr_desc_t  want_desc;
    bit        due;
    if (pops >= seg_nentry[seg]) begin
      return;
    end
    due = greedy ? phase_valid : rel() == pop_cycle(seg, pops);
    if (!due) begin
      return;
    end
    want = expected_phase(seg, pops);
    checks++;
    if (!phase_valid) begin
      fail($sformatf(
           "phase entry %0d (beat %0d) not in the queue at its pop", pops, entry_beat[seg][pops]));
    end else if (phase !== want) begin
      fail($sformatf(
           "phase entry %0d (burst %0d, beat %0d) shift %0d phase %0d drift %0d limit %0d last %0d, expected %0d %0d %0d %0d %0d",
           pops,
           entry_burst[seg][pops],
           entry_beat[seg][pops],
           phase.shift,
           phase.phase,
           $signed(
               phase.drift
           ),
           phase.limit,
           phase.last,
           want.shift,
           want.phase,
           $signed(
               want.drift
           ),
           want.limit,
           want.last
           ));
    end
    phase_pop = phase_valid;
    if (want.last) begin
      want_desc = expected_desc(seg, desc_pops);
      checks++;
      if (!desc_valid) begin
        fail($sformatf("descriptor %0d not in the queue at its last pop", desc_pops));
      end else if (desc !== want_desc) begin
        fail($sformatf(
             "descriptor %0d seq %0d src %0d found %0d offset %0d phase %0d metric %0d energy %0d gain %0d first_out %0d len %0d, expected %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             desc_pops,
             desc.rec.seq,
             desc.rec.src,
             desc.rec.found,
             $signed(
                 desc.rec.offset
             ),
             desc.rec.phase,
             desc.rec.metric,
             desc.rec.energy,
             desc.rec.gain,
             desc.first_out,
             desc.len,
             want_desc.rec.seq,
             want_desc.rec.src,
             want_desc.rec.found,
             $signed(
                 want_desc.rec.offset
             ),
             want_desc.rec.phase,
             want_desc.rec.metric,
             want_desc.rec.energy,
             want_desc.rec.gain,
             want_desc.first_out,
             want_desc.len
             ));
      end
      desc_pop = desc_valid;
      desc_pops++;
    end
    pops++;
  endtask

  task automatic run_segment(input int s);
    int next_dec;
    int deadline_count;
    seg   = s;
    rst_n = 1'b0;
    for (int k = 0; k < seg_reset[s]; k++) begin
      idle_inputs();
      beat_valid = $urandom_range(0, 1);
      dec_valid  = $urandom_range(0, 1);
      @(negedge clk);
    end
    rst_n       = 1'b1;
    seg_start   = cycle;
    running     = 1'b1;
    pushes      = 0;
    desc_pushes = 0;
    pops        = 0;
    desc_pops   = 0;
    next_dec    = 0;
    while (rel() < seg_cut[s]) begin
      idle_inputs();
      if (rel() >= 1 && rel() - 1 < seg_beats[s]) begin
        drive_beat(s, rel() - 1);
      end else if (rel() >= 1) begin
        beat_valid = 1'b1;
        beat_idx   = TR_BEAT_IDX_W'(rel() - 1);
      end
      if (next_dec < seg_ndec[s] && rel() == int'(dec_field[s][next_dec][0])) begin
        drive_dec(s, next_dec);
        next_dec++;
      end
      pop_if_due();
      @(negedge clk);
    end
    running = 1'b0;

    // every entry due before the cut was pushed and, unless greedy, popped
    deadline_count = 0;
    for (int k = 0; k < seg_nentry[s]; k++) begin
      if (entry_beat[s][k] + TR_ENGINE_LAG + TR_ENGINE_PIPE < seg_cut[s]) begin
        deadline_count = k + 1;
      end
    end
    checks++;
    if (pushes < deadline_count) begin
      fail(
          $sformatf(
          "segment %0d: %0d phase entries pushed, %0d due before the cut", s, pushes, deadline_count
          ));
    end
    if (s == nsegs - 1 || seg_cut[s] >= seg_beats[s]) begin
      checks++;
      if (pops != seg_nentry[s] || desc_pops != seg_nburst[s] || next_dec != seg_ndec[s]) begin
        fail($sformatf(
             "segment %0d: %0d of %0d phase entries and %0d of %0d descriptors popped",
             s,
             pops,
             seg_nentry[s],
             desc_pops,
             seg_nburst[s]
             ));
      end
      checks++;
      if (phase_valid || desc_valid) begin
        fail($sformatf("segment %0d: queues not empty at its end", s));
      end
    end
  endtask

  initial begin
    errors  = 0;
    checks  = 0;
    running = 1'b0;
    seg     = 0;
    rst_n   = 1'b0;
    idle_inputs();
    if (!$value$plusargs("name=%s", name)) name = "timing";
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    greedy = $test$plusargs("greedy");
    void'($urandom(seed));
    load();
    @(negedge clk);
    for (int s = 0; s < nsegs; s++) begin
      run_segment(s);
    end
    if (errors == 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s %0d errors in %0d checks", name, errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
