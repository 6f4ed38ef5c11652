module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  `include "standin.svh"

  localparam int MAX_LINES = 8192;
  localparam int ACK_MAX = 6;
  localparam int WATCHDOG_MARGIN = 2000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // unit ports
  logic [EQ_TS_W-1:0] now;
  logic [EQ_SLOTS-1:0] slot_free;
  logic desc_valid;
  eq_desc_t desc;
  logic train_valid;
  eq_train_t train;
  logic job_valid;
  eq_job_t job;
  logic w_valid;
  logic [EST_W-1:0] w;
  logic r_valid;
  r_set_t r_set;
  logic p_valid;
  p_set_t p_set;
  logic [ET_W-1:0] et;
  logic set_valid;
  tap_set_t set_taps;
  eq_record_t set_rec;
  logic tbl_req_valid;
  eq_tbl_req_t tbl_req;
  logic tbl_ack;
  eq_tbl_rsp_t tbl_rsp;
  logic ev_solved;
  logic ev_fb_quality;
  logic ev_fb_short;
  logic ev_fb_busy;
  logic ev_fb_identity;
  logic ev_seq_err;

  bcr_eq_solve u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_now           (now),
      .o_slot_free     (slot_free),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc),
      .i_train_valid   (train_valid),
      .i_train         (train),
      .o_job_valid     (job_valid),
      .o_job           (job),
      .i_w_valid       (w_valid),
      .i_w             (w),
      .i_r_valid       (r_valid),
      .i_r             (r_set),
      .i_p_valid       (p_valid),
      .i_p             (p_set),
      .i_et            (et),
      .o_set_valid     (set_valid),
      .o_set           (set_taps),
      .o_set_rec       (set_rec),
      .i_tbl_req_valid (tbl_req_valid),
      .i_tbl_req       (tbl_req),
      .o_tbl_ack       (tbl_ack),
      .o_tbl_rsp       (tbl_rsp),
      .o_ev_solved     (ev_solved),
      .o_ev_fb_quality (ev_fb_quality),
      .o_ev_fb_short   (ev_fb_short),
      .o_ev_fb_busy    (ev_fb_busy),
      .o_ev_fb_identity(ev_fb_identity),
      .o_ev_seq_err    (ev_seq_err)
  );

  // vector file, one array per kind of line, each in cycle order
  typedef longint row_t[16];

  row_t d_rows[MAX_LINES];
  row_t t_rows[MAX_LINES];
  row_t j_rows[MAX_LINES];
  row_t o_rows[MAX_LINES];
  row_t a_rows[MAX_LINES];
  row_t f_rows[MAX_LINES];
  row_t r_rows[16];
  int d_count;
  int t_count;
  int j_count;
  int o_count;
  int a_count;
  int f_count;
  int r_count;
  longint end_cycle;

  string name;
  string build;
  string lat_mode;
  int checks;
  int failures;
  longint cycle;
  int unsigned lcg;

  task automatic fail(input string what);
    failures++;
    $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    $error("%s", what);
    if (failures > 10) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endtask

  function automatic int fields(input string tag);
    case (tag)
      "D": return 12;
      "T": return 5;
      "J": return 14;
      "O": return 11;
      "A": return 11;
      "F": return 3;
      "R": return 2;
      "E": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic load(input string path);
    int fd;
    string tag;
    row_t row;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s", name, path);
      $fatal(1, "no vector file");
    end
    while ($fscanf(fd, "%s", tag) == 1) begin
      n = fields(tag);
      if (n == 0) begin
        $display("FAIL %s vector line tag %s not understood", name, tag);
        $fatal(1, "bad vector file");
      end
      for (int k = 0; k < n; k++) begin
        if ($fscanf(fd, "%d", row[k]) != 1) begin
          $display("FAIL %s short vector line %s", name, tag);
          $fatal(1, "bad vector file");
        end
      end
      case (tag)
        "D": begin d_rows[d_count] = row; d_count++; end
        "T": begin t_rows[t_count] = row; t_count++; end
        "J": begin j_rows[j_count] = row; j_count++; end
        "O": begin o_rows[o_count] = row; o_count++; end
        "A": begin a_rows[a_count] = row; a_count++; end
        "F": begin f_rows[f_count] = row; f_count++; end
        "R": begin r_rows[r_count] = row; r_count++; end
        default: end_cycle = row[0];
      endcase
      if (d_count >= MAX_LINES || t_count >= MAX_LINES || j_count >= MAX_LINES
          || o_count >= MAX_LINES || a_count >= MAX_LINES || f_count >= MAX_LINES) begin
        $display("FAIL %s vector file too long", name);
        $fatal(1, "bad vector file");
      end
    end
    $fclose(fd);
  endtask

  function automatic logic in_reset(input longint at);
    for (int k = 0; k < r_count; k++) begin
      if (at >= r_rows[k][0] && at < r_rows[k][0] + r_rows[k][1]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint segment_start(input longint at);
    longint start;
    start = 0;
    for (int k = 0; k < r_count; k++) begin
      if (r_rows[k][0] + r_rows[k][1] <= at) begin
        start = r_rows[k][0] + r_rows[k][1];
      end
    end
    return start;
  endfunction

  function automatic int unsigned next_random(input int limit);
    lcg = lcg * 32'd1664525 + 32'd1013904223;
    return (lcg >> 8) % limit;
  endfunction

  // read stream of the running job
  longint w_at;
  longint r_at;
  longint p_at;
  int job_row;
  int d_next;
  int t_next;
  int j_next;
  int o_next;
  int a_next;
  int f_next;
  logic [EQ_SLOTS-1:0] free_expected;
  logic [EQ_SLOTS-1:0] free_care;
  logic apb_busy;
  logic apb_free;
  longint apb_from;
  int apb_row;
  eq_events_t seen_events;

  function automatic eq_cfg_t cfg_of(input row_t row, input int base);
    eq_cfg_t cfg;
    cfg.t = T_W'(row[base]);
    cfg.m = EQ_M_W'(row[base+1]);
    cfg.amp = AMP_W'(row[base+2]);
    cfg.lambda = LAMBDA_W'(row[base+3]);
    cfg.thr = EQ_THR_W'(row[base+4]);
    cfg.bank = row[base+5][0];
    return cfg;
  endfunction

  function automatic tap_set_t set_of(input row_t row, input int base);
    if (row[base] != 0) begin
      return identity_set();
    end
    return standin_set(32'(row[base+1]), 32'(row[base+2]), 32'(row[base+3]));
  endfunction

  // a job's reads end by these bounds after its start
  task automatic plan_reads(input longint start, input row_t row);
    int tb_beats;
    int passes;
    int w_limit;
    int r_limit;
    int p_limit;
    tb_beats = int'(row[3]) / LANES;
    passes = (int'(row[4]) + 1) / 2;
    w_limit = tb_beats * passes + FOE_LAT;
    r_limit = tb_beats * R_SWEEPS + R_LAT;
    p_limit = max2(tb_beats * R_SWEEPS, tb_beats * passes + FOE_LAT) + tb_beats * NTAPS + P_LAT;
    if (lat_mode == "max") begin
      w_at = start + w_limit;
      r_at = start + r_limit;
      p_at = start + p_limit;
    end else begin
      w_at = start + 1 + next_random(w_limit);
      r_at = start + 1 + next_random(r_limit);
      p_at = w_at + 1 + next_random(int'(start + p_limit - w_at));
    end
  endtask

  // inputs of each cycle, set half a cycle ahead of the edge that takes them
  always @(negedge clk) begin
    rst_n <= !in_reset(cycle);
    now <= EQ_TS_W'(cycle - segment_start(cycle));
    desc_valid <= 1'b0;
    train_valid <= 1'b0;
    w_valid <= 1'b0;
    r_valid <= 1'b0;
    p_valid <= 1'b0;

    if (d_next < d_count && d_rows[d_next][0] == cycle) begin
      desc_valid <= 1'b1;
      desc.seq <= EQ_SEQ_W'(d_rows[d_next][1]);
      desc.src <= SRC_W'(d_rows[d_next][2]);
      desc.admitted <= d_rows[d_next][3][0];
      desc.slot <= EQ_SLOT_W'(d_rows[d_next][4]);
      desc.cfg <= cfg_of(d_rows[d_next], 5);
      desc.t_first <= EQ_TS_W'(d_rows[d_next][11]);
      d_next++;
    end

    if (t_next < t_count && t_rows[t_next][0] == cycle) begin
      train_valid <= 1'b1;
      train.seq <= EQ_SEQ_W'(t_rows[t_next][1]);
      train.slot <= EQ_SLOT_W'(t_rows[t_next][2]);
      train.short_len <= t_rows[t_next][3][0];
      train.short_train <= t_rows[t_next][4][0];
      t_next++;
    end

    if (job_row >= 0) begin
      if (cycle == w_at) begin
        w_valid <= 1'b1;
        w <= EST_W'(j_rows[job_row][11]);
      end
      if (cycle == r_at) begin
        r_valid <= 1'b1;
        r_set <= '0;
        r_set[0] <= r_val_t'(j_rows[job_row][9]);
      end
      if (cycle == p_at) begin
        p_valid <= 1'b1;
        p_set <= '0;
        p_set[0] <= p_val_t'(j_rows[job_row][10]);
        et <= ET_W'({j_rows[job_row][13][15:0], j_rows[job_row][12][0]});
      end
    end

    while (f_next < f_count && f_rows[f_next][0] <= cycle) begin
      free_expected <= EQ_SLOTS'(f_rows[f_next][1]);
      free_care <= EQ_SLOTS'(f_rows[f_next][2]);
      f_next++;
    end
  end

  // outputs of each cycle, taken at its closing edge
  always @(posedge clk) begin
    if (rst_n) begin
      if ((slot_free & free_care) != (free_expected & free_care)) begin
        fail($sformatf("o_slot_free %b, expected %b where %b", slot_free, free_expected, free_care));
      end
      if (free_care != '0) begin
        checks++;
      end

      // jobs
      if (j_next < j_count && j_rows[j_next][0] < cycle) begin
        fail($sformatf("no job start for burst %0d at cycle %0d", j_rows[j_next][1], j_rows[j_next][0]));
        j_next++;
      end
      if (job_valid) begin
        if (j_next < j_count && j_rows[j_next][0] == cycle) begin
          check(job.seq == EQ_SEQ_W'(j_rows[j_next][1]) && job.slot == EQ_SLOT_W'(j_rows[j_next][2])
                && job.cfg == cfg_of(j_rows[j_next], 3),
                $sformatf("job seq %0d slot %0d, expected burst %0d slot %0d", job.seq, job.slot,
                          j_rows[j_next][1], j_rows[j_next][2]));
          job_row = j_next;
          plan_reads(cycle, j_rows[j_next]);
          j_next++;
        end else begin
          fail($sformatf("unexpected job start, seq %0d", job.seq));
        end
      end

      // events belong to the set of the burst, within the two cycles before it
      seen_events.solved = seen_events.solved | ev_solved;
      seen_events.fb_quality = seen_events.fb_quality | ev_fb_quality;
      seen_events.fb_short = seen_events.fb_short | ev_fb_short;
      seen_events.fb_busy = seen_events.fb_busy | ev_fb_busy;
      seen_events.fb_identity = seen_events.fb_identity | ev_fb_identity;
      seen_events.seq_err = seen_events.seq_err | ev_seq_err;
      if ((ev_solved || ev_fb_quality || ev_fb_short || ev_fb_busy || ev_fb_identity || ev_seq_err)
          && !(o_next < o_count && cycle >= o_rows[o_next][0] - 2 && cycle <= o_rows[o_next][0])) begin
        fail("event pulse away from a set choice");
      end

      // sets
      if (o_next < o_count && o_rows[o_next][0] < cycle) begin
        fail($sformatf("no set for burst %0d at cycle %0d", o_rows[o_next][1], o_rows[o_next][0]));
        o_next++;
      end
      if (set_valid) begin
        if (o_next < o_count && o_rows[o_next][0] == cycle) begin
          check(set_rec.seq == EQ_SEQ_W'(o_rows[o_next][1]) && set_rec.src == SRC_W'(o_rows[o_next][2]),
                $sformatf("set of seq %0d src %0d, expected %0d %0d", set_rec.seq, set_rec.src,
                          o_rows[o_next][1], o_rows[o_next][2]));
          check(set_rec.reason == fb_reason_e'(o_rows[o_next][3])
                && set_rec.kind == set_kind_e'(o_rows[o_next][4]),
                $sformatf("burst %0d reason %0d kind %0d, expected %0d %0d", o_rows[o_next][1],
                          set_rec.reason, set_rec.kind, o_rows[o_next][3], o_rows[o_next][4]));
          check(set_rec.quality == QUAL_EQ_W'(o_rows[o_next][5])
                && set_rec.step == EST_W'(o_rows[o_next][6]),
                $sformatf("burst %0d quality %0d step %0d, expected %0d %0d", o_rows[o_next][1],
                          set_rec.quality, set_rec.step, o_rows[o_next][5], o_rows[o_next][6]));
          check(set_taps == set_of(o_rows[o_next], 7),
                $sformatf("burst %0d set differs from the expected one", o_rows[o_next][1]));
          check(seen_events.solved == (o_rows[o_next][4] == 0)
                && seen_events.fb_quality == (o_rows[o_next][3] == 1)
                && seen_events.fb_short == (o_rows[o_next][3] == 2)
                && seen_events.fb_busy == (o_rows[o_next][3] == 3)
                && seen_events.fb_identity == (o_rows[o_next][4] == 2) && !seen_events.seq_err,
                $sformatf("burst %0d events %b", o_rows[o_next][1], seen_events));
          o_next++;
        end else begin
          fail($sformatf("unexpected set, seq %0d", set_rec.seq));
        end
        seen_events = '0;
      end

      // table commands, each held until its acknowledge
      apb_free = !apb_busy;
      if (tbl_ack) begin
        if (!apb_busy) begin
          fail("table acknowledge without a command");
        end else begin
          check(cycle - apb_from < ACK_MAX,
                $sformatf("table command of cycle %0d acknowledged after %0d cycles", apb_from,
                          cycle - apb_from));
          if (a_rows[apb_row][1] == 1) begin
            check(tbl_rsp.valid == a_rows[apb_row][6][0] && tbl_rsp.set == set_of(a_rows[apb_row], 7),
                  $sformatf("table read of entry %0d at cycle %0d, valid %0d expected %0d",
                            a_rows[apb_row][2], apb_from, tbl_rsp.valid, a_rows[apb_row][6]));
          end
        end
        apb_free = 1'b1;
      end else if (apb_busy && cycle - apb_from >= ACK_MAX) begin
        fail($sformatf("table command of cycle %0d not acknowledged", apb_from));
        apb_free = 1'b1;
      end
      apb_busy <= !apb_free;
      if (apb_free) begin
        tbl_req_valid <= 1'b0;
      end
      if (apb_free && a_next < a_count && a_rows[a_next][0] <= cycle + 1) begin
        apb_busy <= 1'b1;
        apb_from <= cycle + 1;
        apb_row <= a_next;
        tbl_req_valid <= 1'b1;
        tbl_req.op <= tbl_op_e'(a_rows[a_next][1]);
        tbl_req.idx <= SRC_W'(a_rows[a_next][2]);
        tbl_req.set <= standin_set(32'(a_rows[a_next][3]), 32'(a_rows[a_next][4]),
                                   32'(a_rows[a_next][5]));
        a_next++;
      end
    end else begin
      job_row = -1;
      seen_events = '0;
    end
    if (cycle > end_cycle + WATCHDOG_MARGIN) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $fatal(1, "watchdog");
    end
    cycle++;
  end

  initial begin
    checks = 0;
    failures = 0;
    cycle = 0;
    job_row = -1;
    d_next = 0;
    t_next = 0;
    j_next = 0;
    o_next = 0;
    a_next = 0;
    f_next = 0;
    apb_busy = 1'b0;
    seen_events = '0;
    free_expected = '1;
    free_care = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    desc = '0;
    train = '0;
    w = '0;
    r_set = '0;
    p_set = '0;
    et = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("name=%s", name)) begin
      name = "solve";
    end
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    if (!$value$plusargs("lat=%s", lat_mode)) begin
      lat_mode = "rand";
    end
    if (!$value$plusargs("seed=%d", lcg)) begin
      lcg = 1;
    end
    load({build, "/vectors.txt"});
    if (o_count == 0 || f_count == 0) begin
      $display("FAIL %s vector file holds no expected set", name);
      $fatal(1, "empty vectors");
    end

    while (cycle <= end_cycle) begin
      @(posedge clk);
    end
    @(negedge clk);
    check(d_next == d_count && t_next == t_count, "stimulus not all driven");
    check(j_next == j_count, $sformatf("%0d of %0d job starts seen", j_next, j_count));
    check(o_next == o_count, $sformatf("%0d of %0d sets seen", o_next, o_count));
    check(a_next == a_count && !apb_busy, $sformatf("%0d of %0d table commands done", a_next, a_count));
    if (failures == 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s %0d failures", name, failures);
    end
    $finish;
  end

endmodule
