module tb;
  import bcr_pkg::*;
  import bcr_tr_pkg::*;

  localparam int WATCHDOG_MARGIN = 100;
  localparam int EVENT_LAG = 2;
  localparam int EVENT_BITS = $bits(tr_events_t);
  localparam int WORDS = (TR_BEAT_W + 31) / 32;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // unit
  logic                           s_tvalid;
  tr_beat_t                       s_tdata;
  logic                           g_tvalid;
  tr_grant_t                      g_tdata;
  logic                           g_tready;
  logic       [      TR_TS_W-1:0] now;
  logic                           beat_valid;
  tr_beat_t                       beat;
  logic       [TR_BEAT_IDX_W-1:0] beat_idx;
  logic                           win_start;
  tr_win_t                        win;
  logic                           dl_valid;
  tr_beat_t                       dl_beat;
  logic       [TR_BEAT_IDX_W-1:0] dl_idx;
  tr_events_t                     events;

  bcr_tr_ingress u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_s_tvalid  (s_tvalid),
      .i_s_tdata   (s_tdata),
      .i_g_tvalid  (g_tvalid),
      .i_g_tdata   (g_tdata),
      .o_g_tready  (g_tready),
      .o_now       (now),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .o_beat_idx  (beat_idx),
      .o_win_start (win_start),
      .o_win       (win),
      .o_dl_valid  (dl_valid),
      .o_dl_beat   (dl_beat),
      .o_dl_idx    (dl_idx),
      .o_events    (events)
  );

  string name;
  string build;
  int    fd;
  int    cycle;
  int    checks;
  int    errors;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("FAIL %s cycle %0d: %s", name, cycle, message);
    end
  endfunction

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) begin
      fail(message);
    end
  endfunction

  // a beat's bits from its token, the same for driving and for checking
  function automatic tr_beat_t expand(input logic [31:0] token);
    logic [WORDS*32-1:0] bits;
    logic [31:0] state;
    state = token ^ 32'h9e37_79b9;
    if (state == '0) begin
      state = 32'h1;
    end
    for (int word = 0; word < WORDS; word++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      bits[word*32+:32] = state;
    end
    return tr_beat_t'(bits[TR_BEAT_W-1:0]);
  endfunction

  function automatic tr_beat_t expected_beat(input int kind, input logic [31:0] token);
    return (kind != 0) ? expand(token) : '0;
  endfunction

  // event counts, which may lag their cycle by up to EVENT_LAG cycles
  int expected_total[EVENT_BITS];
  int expected_before[EVENT_LAG+1][EVENT_BITS];
  int seen_total[EVENT_BITS];

  task automatic check_events(input logic first_cycle, input logic [EVENT_BITS-1:0] expected);
    if (first_cycle) begin
      for (int bit_index = 0; bit_index < EVENT_BITS; bit_index++) begin
        expected_total[bit_index] = 0;
        seen_total[bit_index] = 0;
        for (int lag = 0; lag <= EVENT_LAG; lag++) begin
          expected_before[lag][bit_index] = 0;
        end
      end
    end
    for (int bit_index = 0; bit_index < EVENT_BITS; bit_index++) begin
      for (int lag = EVENT_LAG; lag > 0; lag--) begin
        expected_before[lag][bit_index] = expected_before[lag-1][bit_index];
      end
      expected_total[bit_index] += int'(expected[bit_index]);
      expected_before[0][bit_index] = expected_total[bit_index];
      seen_total[bit_index] += int'(events[bit_index]);
      check(
          seen_total[bit_index] <= expected_total[bit_index]
            && seen_total[bit_index] >= expected_before[EVENT_LAG][bit_index],
          $sformatf(
          "event bit %0d: %0d seen, %0d expected by now, %0d %0d cycles ago",
          bit_index,
          seen_total[bit_index],
          expected_total[bit_index],
          expected_before[EVENT_LAG][bit_index],
          EVENT_LAG
          ));
    end
  endtask

  task automatic run();
    int lanes;
    int w_max;
    int d;
    int dl_cycles;
    int ncycles;
    int code;
    logic in_rst_n;
    logic in_tvalid;
    logic [31:0] in_token;
    logic in_gvalid;
    logic [63:0] in_grant;
    int chk;
    int want_tready;
    logic [31:0] want_now;
    int want_bv;
    int want_bkind;
    logic [31:0] want_btok;
    logic [31:0] want_bidx;
    int want_ws;
    logic [31:0] want_seq;
    logic [63:0] want_grant;
    logic [31:0] want_fb;
    logic [31:0] want_lb;
    int want_dlv;
    int want_dlkind;
    logic [31:0] want_dltok;
    logic [31:0] want_dlidx;
    logic [31:0] want_events;
    logic was_reset;

    code = $fscanf(fd, "%d %d %d %d %d\n", lanes, w_max, d, dl_cycles, ncycles);
    if (code != 5 || lanes != LANES || w_max != TR_W_MAX || d != TR_D
        || dl_cycles != TR_DL_CYCLES) begin
      $display("FAIL %s vectors for LANES %0d W_MAX %0d D %0d DL %0d, build has %0d %0d %0d %0d",
               name, lanes, w_max, d, dl_cycles, LANES, TR_W_MAX, TR_D, TR_DL_CYCLES);
      $finish;
    end

    watchdog  = cycle + ncycles + WATCHDOG_MARGIN;
    was_reset = 1'b1;
    for (int step = 0; step < ncycles; step++) begin
      code = $fscanf(
          fd,
          "%h %h %h %h %h %d %d %h %d %d %h %h %d %h %h %h %h %d %d %h %h %h\n",
          in_rst_n,
          in_tvalid,
          in_token,
          in_gvalid,
          in_grant,
          chk,
          want_tready,
          want_now,
          want_bv,
          want_bkind,
          want_btok,
          want_bidx,
          want_ws,
          want_seq,
          want_grant,
          want_fb,
          want_lb,
          want_dlv,
          want_dlkind,
          want_dltok,
          want_dlidx,
          want_events
      );
      if (code != 22) begin
        $display("FAIL %s vector line %0d unreadable", name, step + 2);
        $finish;
      end

      // inputs a tenth of a cycle after the edge, outputs checked shortly before the next
      rst_n = in_rst_n;
      s_tvalid = in_tvalid;
      s_tdata = expand(in_token);
      g_tvalid = in_gvalid;
      g_tdata = tr_grant_t'(in_grant);
      #7;

      check(g_tready === want_tready[0], $sformatf("tready %b, expected %0d", g_tready, want_tready
            ));
      if (chk != 0) begin
        check(now === want_now, $sformatf("now %h, expected %h", now, want_now));
        check(beat_valid === want_bv[0], $sformatf(
              "beat_valid %b, expected %0d", beat_valid, want_bv));
        if (want_bv != 0) begin
          check(beat === expected_beat(want_bkind, want_btok), $sformatf(
                "beat differs from %s %h", (want_bkind != 0) ? "token" : "zeros", want_btok));
          check(beat_idx === TR_BEAT_IDX_W'(want_bidx), $sformatf(
                "beat_idx %h, expected %h", beat_idx, want_bidx));
        end
        check(win_start === want_ws[0], $sformatf("win_start %b, expected %0d", win_start, want_ws
              ));
        if (want_ws != 0) begin
          check(
              win.seq === TR_SEQ_W'(want_seq) && win.grant === tr_grant_t'(want_grant)
                && win.first_beat === TR_BEAT_IDX_W'(want_fb)
                && win.last_beat === TR_BEAT_IDX_W'(want_lb),
              $sformatf(
              "window seq %h grant %h FB %h LB %h, expected %h %h %h %h",
              win.seq,
              win.grant,
              win.first_beat,
              win.last_beat,
              want_seq,
              want_grant,
              want_fb,
              want_lb
              ));
        end
        check(dl_valid === want_dlv[0], $sformatf("dl_valid %b, expected %0d", dl_valid, want_dlv));
        if (want_dlv != 0) begin
          check(
              dl_beat === expected_beat(want_dlkind, want_dltok), $sformatf(
              "delayed beat differs from %s %h", (want_dlkind != 0) ? "token" : "zeros", want_dltok
              ));
          check(dl_idx === TR_BEAT_IDX_W'(want_dlidx), $sformatf(
                "dl_idx %h, expected %h", dl_idx, want_dlidx));
        end
        check_events(was_reset, want_events[EVENT_BITS-1:0]);
      end
      was_reset = (chk == 0);
      @(posedge clk);
      #1;
    end
  endtask

  // watchdog
  int watchdog;

  always @(posedge clk) begin
    if (watchdog > 0 && cycle > watchdog) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $finish;
    end
  end

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    watchdog = 0;
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    g_tvalid = 1'b0;
    g_tdata = '0;
    if (!$value$plusargs("name=%s", name)) begin
      name = "ingress";
    end
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $finish;
    end
    @(posedge clk);
    #1;
    run();
    $fclose(fd);
    if (checks == 0) begin
      $display("FAIL %s nothing checked", name);
    end else if (errors > 0) begin
      $display("FAIL %s %0d errors in %0d checks", name, errors, checks);
    end else begin
      $display("PASS %s checks=%0d", name, checks);
    end
    $finish;
  end

endmodule
