module tb;
  import bcr_pkg::*;
  import bcr_tr_pkg::*;

  localparam int MAX_SEGS = 8;
  localparam int MAX_WINS = 128;
  localparam int WORDS = 4 * TR_SPB;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // unit
  logic                           beat_valid;
  tr_beat_t                       beat;
  logic       [TR_BEAT_IDX_W-1:0] beat_idx;
  logic                           win_start;
  tr_win_t                        win;
  logic       [     TR_PAT_W-1:0] pattern;
  logic       [     TR_THR_W-1:0] thr;
  logic       [       TR_H_W-1:0] half;
  logic       [   TR_LEVEL_W-1:0] level;
  logic                           dec_valid;
  tr_dec_t                        dec;
  tr_events_t                     events;

  bcr_tr_detect u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_beat_valid(beat_valid),
      .i_beat      (beat),
      .i_beat_idx  (beat_idx),
      .i_win_start (win_start),
      .i_win       (win),
      .i_pattern   (pattern),
      .i_thr       (thr),
      .i_half      (half),
      .i_level     (level),
      .o_dec_valid (dec_valid),
      .o_dec       (dec),
      .o_events    (events)
  );

  // vectors
  string name;
  string build;
  int nsegs;
  int seg_beats[MAX_SEGS];
  int seg_base[MAX_SEGS];
  int seg_reset[MAX_SEGS];
  int seg_wins[MAX_SEGS];
  int seg_first[MAX_SEGS];
  int seg_offset[MAX_SEGS];
  int samples[];
  int nwins;
  int w_fb[MAX_WINS];
  int w_seq[MAX_WINS];
  int w_src[MAX_WINS];
  longint w_t0[MAX_WINS];
  int w_len[MAX_WINS];
  int w_half[MAX_WINS];
  longint w_first_beat[MAX_WINS];
  longint w_last_beat[MAX_WINS];
  int w_thr[MAX_WINS];
  int w_smooth[MAX_WINS];
  int w_level[MAX_WINS];
  logic [TR_PAT_W-1:0] w_pattern[MAX_WINS];
  int x_valid[MAX_WINS];
  int x_found[MAX_WINS];
  longint x_peak[MAX_WINS];
  int x_fine[MAX_WINS];
  longint x_metric[MAX_WINS];
  longint x_energy[MAX_WINS];
  int x_deadline[MAX_WINS];

  int checks;
  int errors;
  int seg;
  int seg_start;
  int next_win;
  int decisions;
  int slack_min;
  int watchdog;
  int overlaps;
  int min_overlaps;

  function automatic void fail(input string what);
    $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    errors++;
  endfunction

  task automatic load();
    int fd;
    int code;
    int lanes;
    int d;
    int total;
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $fatal(1);
    end
    code = $fscanf(fd, "%d %d %d", lanes, d, nsegs);
    if (code != 3 || lanes != LANES || d != TR_D || nsegs > MAX_SEGS) begin
      $display("FAIL %s vectors for LANES %0d D %0d, build has %0d %0d", name, lanes, d, LANES,
               TR_D);
      $fatal(1);
    end
    total = 0;
    nwins = 0;
    for (int s = 0; s < nsegs; s++) begin
      code = $fscanf(fd, "%d %d %d %d", seg_beats[s], seg_base[s], seg_reset[s], seg_wins[s]);
      if (code != 4 || nwins + seg_wins[s] > MAX_WINS) begin
        $display("FAIL %s segment %0d unreadable", name, s);
        $fatal(1);
      end
      seg_offset[s] = total;
      seg_first[s]  = nwins;
      total += seg_beats[s] * WORDS;
      samples = new[total] (samples);
      for (int k = seg_offset[s]; k < total; k++) begin
        if ($fscanf(fd, "%d", samples[k]) != 1) begin
          $display("FAIL %s sample %0d unreadable", name, k);
          $fatal(1);
        end
      end
      for (int w = nwins; w < nwins + seg_wins[s]; w++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %h",
            w_fb[w],
            w_seq[w],
            w_src[w],
            w_t0[w],
            w_len[w],
            w_half[w],
            w_first_beat[w],
            w_last_beat[w],
            w_thr[w],
            w_smooth[w],
            w_level[w],
            w_pattern[w]
        );
        code += $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            x_valid[w],
            x_found[w],
            x_peak[w],
            x_fine[w],
            x_metric[w],
            x_energy[w],
            x_deadline[w]
        );
        if (code != 19) begin
          $display("FAIL %s window %0d unreadable", name, w);
          $fatal(1);
        end
      end
      nwins += seg_wins[s];
    end
    $fclose(fd);
  endtask

  // inputs, driven on the falling edge; settings change every cycle outside window starts
  task automatic scramble();
    win_start = 1'b0;
    win       = tr_win_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    for (int word = 0; word < TR_PAT_W / 32; word++) begin
      pattern[32*word+:32] = $urandom();
    end
    thr   = TR_THR_W'($urandom());
    half  = TR_H_W'($urandom());
    level = TR_LEVEL_W'($urandom());
  endtask

  task automatic drive_beat(input int s, input int b);
    int base;
    base = seg_offset[s] + b * WORDS;
    beat_valid = 1'b1;
    beat_idx = TR_BEAT_IDX_W'(seg_base[s] + b);
    for (int k = 0; k < TR_SPB; k++) begin
      beat.x[k].i = sym_t'(samples[base+2*k]);
      beat.x[k].q = sym_t'(samples[base+2*k+1]);
      beat.y[k].i = sym_t'(samples[base+2*TR_SPB+2*k]);
      beat.y[k].q = sym_t'(samples[base+2*TR_SPB+2*k+1]);
    end
  endtask

  task automatic drive_idle();
    beat_valid = 1'b0;
    beat_idx   = TR_BEAT_IDX_W'($urandom());
    for (int k = 0; k < TR_SPB; k++) begin
      beat.x[k] = cplx_t'($urandom());
      beat.y[k] = cplx_t'($urandom());
    end
  endtask

  task automatic drive_window(input int w);
    win_start       = 1'b1;
    win.seq         = TR_SEQ_W'(w_seq[w]);
    win.grant.src   = SRC_W'(w_src[w]);
    win.grant.start = TR_TS_W'(w_t0[w]);
    win.grant.len   = TR_LEN_W'(w_len[w]);
    win.grant.half  = TR_HW_W'(w_half[w]);
    win.first_beat  = TR_BEAT_IDX_W'(w_first_beat[w]);
    win.last_beat   = TR_BEAT_IDX_W'(w_last_beat[w]);
    pattern         = w_pattern[w];
    thr             = TR_THR_W'(w_thr[w]);
    half            = TR_H_W'(w_smooth[w]);
    level           = TR_LEVEL_W'(w_level[w]);
  endtask

  // decisions of the running segment, in order
  task automatic check_decision();
    int w;
    int deadline;
    w = next_win;
    while (w < seg_first[seg] + seg_wins[seg] && !x_valid[w]) begin
      w++;
    end
    if (w >= seg_first[seg] + seg_wins[seg]) begin
      fail($sformatf("decision seq %0d with no window open", dec.seq));
      return;
    end
    next_win = w + 1;
    decisions++;
    deadline = seg_start + x_deadline[w];
    checks++;
    if (cycle > deadline) begin
      fail($sformatf("window %0d decided in cycle %0d, after its bound %0d", w, cycle, deadline));
    end
    if (deadline - cycle < slack_min) begin
      slack_min = deadline - cycle;
    end
    check_field(w, "seq", dec.seq, w_seq[w]);
    check_field(w, "src", dec.grant.src, w_src[w]);
    check_field(w, "start", dec.grant.start, w_t0[w]);
    check_field(w, "len", dec.grant.len, w_len[w]);
    check_field(w, "W", dec.grant.half, w_half[w]);
    check_field(w, "last_beat", dec.last_beat, w_last_beat[w]);
    check_field(w, "found", dec.found, x_found[w]);
    check_field(w, "peak", dec.peak, x_peak[w]);
    check_field(w, "fine", longint'($signed(dec.fine)), x_fine[w]);
    check_field(w, "metric", dec.metric, x_metric[w]);
    check_field(w, "energy", dec.energy, x_energy[w]);
    check_field(w, "H", dec.half, w_smooth[w]);
    check_field(w, "level", dec.level, w_level[w]);
    check_field(w, "found event", events.found, x_found[w]);
    check_field(w, "not_found event", events.not_found, !x_found[w]);
  endtask

  task automatic check_field(input int w, input string field, input longint got,
                             input longint want);
    checks++;
    if (got != want) begin
      fail($sformatf("window %0d %s %0d, expected %0d", w, field, got, want));
    end
  endtask

  task automatic check_segment_end();
    for (int w = next_win; w < seg_first[seg] + seg_wins[seg]; w++) begin
      checks++;
      if (x_valid[w]) begin
        fail($sformatf("no decision for window %0d", w));
      end
    end
  endtask

  // monitor
  always @(negedge clk) begin
    if (rst_n) begin
      if (dec_valid) begin
        check_decision();
      end else if (events != '0) begin
        fail("event without a decision");
      end
      if (events.limit || events.gap || events.overlap || events.order || events.late
          || events.range || events.grant) begin
        fail("event of another unit");
      end
    end
    if (cycle > watchdog) begin
      $display("FAIL %s watchdog at cycle %0d, %0d decisions", name, cycle, decisions);
      $fatal(1);
    end
  end

  initial begin
    int w;
    if (!$value$plusargs("name=%s", name)) name = "detect";
    if (!$value$plusargs("build=%s", build)) build = ".";
    checks    = 0;
    errors    = 0;
    decisions = 0;
    slack_min = 1 << 30;
    overlaps  = 0;
    if (!$value$plusargs("min_overlaps=%d", min_overlaps)) min_overlaps = 0;
    watchdog  = 1 << 30;
    seg       = 0;
    next_win  = 0;
    seg_start = 0;
    rst_n     = 1'b0;
    scramble();
    drive_idle();
    load();
    watchdog = 100;
    for (int s = 0; s < nsegs; s++) begin
      watchdog += seg_beats[s] + seg_reset[s] + 4;
    end

    for (int s = 0; s < nsegs; s++) begin
      // reset, then the cycle with no beat, then the beats
      @(negedge clk);
      rst_n = 1'b0;
      scramble();
      drive_idle();
      repeat (seg_reset[s]) @(negedge clk);
      seg       = s;
      next_win  = seg_first[s];
      rst_n     = 1'b1;
      seg_start = cycle;
      w         = seg_first[s];
      for (int b = 0; b < seg_beats[s]; b++) begin
        @(negedge clk);
        scramble();
        drive_beat(s, b);
        if (w < seg_first[s] + seg_wins[s] && w_fb[w] == b) begin
          drive_window(w);
          if (next_win < w && x_valid[w-1]) begin
            overlaps++;
          end
          w++;
        end
      end
      @(negedge clk);
      check_segment_end();
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    checks++;
    if (overlaps < min_overlaps) begin
      fail($sformatf(
           "%0d windows started before the last decision, %0d wanted", overlaps, min_overlaps));
    end

    if (errors == 0) begin
      $display("PASS %s checks=%0d decisions=%0d overlaps=%0d slack=%0d", name, checks, decisions,
               overlaps, slack_min);
    end else begin
      $display("FAIL %s %0d errors", name, errors);
      $error("failed");
    end
    $finish;
  end

endmodule
