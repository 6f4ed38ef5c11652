module tb;
  import bcr_pkg::*;

  localparam int WORD_BEATS = SYNC_SPAN / LANES;
  localparam int EVENT_LAT = 1;
  localparam int HEAD_LAG = 1 + RD_PIPE;
  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_LIMIT = 4000;
  localparam int WORDS = BEAT_W / 32;
  localparam int DROP_HEAD = 20;
  localparam int DROP_LENGTH = 60;

  typedef struct {
    logic [SEQ_W-1:0] seq;
    logic [SRC_W-1:0] src;
    int               offset;
    int               length;
    int               first_cycle;
    int               dec_cycle;
    sync_dec_t        dec;
    logic             dec_seen;
    int               dec_arrival;
    int               kept;
    int               dropped;
    logic             trunc;
    logic             open;
    logic             aborted;
  } burst_t;

  typedef struct {
    int                    burst;
    int                    index;
    beat_t                 data;
    logic [LANE_CNT_W-1:0] lanes;
    logic                  head;
    logic                  last;
    rec_t                  rec;
    logic                  bad_trunc;
    logic                  bad_overrun;
    int                    arrival;
  } expect_t;

  // stimulus settings
  string                         name;
  int unsigned                   seed;
  int                            burst_total;
  int                            len_min;
  int                            len_max;
  int                            gap_min;
  int                            gap_max;
  int                            offset_arg;
  string                         dec_mode;
  string                         ready_mode;
  int                            ready_pct;
  int                            stall_min;
  int                            stall_max;
  int                            stall_gap;
  int                            no_drop;
  int                            reset_at;

  // dut ports
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          in_valid;
  beat_t                         in_data;
  pipe_side_t                    in_side;
  logic                          dec_valid;
  sync_dec_t                     dec;
  logic                          out_valid;
  logic                          out_ready;
  beat_t                         out_data;
  logic        [TUSER_OUT_W-1:0] out_user;
  logic                          out_last;
  logic                          ev_dropped;
  logic                          ev_overrun;
  logic                          ev_lost;

  always #5 clk = ~clk;

  bcr_egress u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_valid           (in_valid),
      .i_data            (in_data),
      .i_side            (in_side),
      .i_dec_valid       (dec_valid),
      .i_dec             (dec),
      .o_m_tvalid        (out_valid),
      .i_m_tready        (out_ready),
      .o_m_tdata         (out_data),
      .o_m_tuser         (out_user),
      .o_m_tlast         (out_last),
      .o_ev_dropped_beat (ev_dropped),
      .o_ev_overrun_burst(ev_overrun),
      .o_ev_lost_burst   (ev_lost)
  );

  // model state
  burst_t                    bursts           [        $];
  expect_t                   expected         [        $];
  int                        dec_queue        [        $];
  int                        used;
  int                        used_max;
  int                        checks;
  int                        errors;
  int                        now;
  int                        last_out;
  logic                      prev_stalled;
  beat_t                     prev_data;
  logic    [TUSER_OUT_W-1:0] prev_user;
  logic                      prev_last;
  logic    [            2:0] event_pipe       [EVENT_LAT];
  int                        drops_total;
  int                        lost_total;
  int                        overrun_total;
  int                        beats_out;
  int                        head_lag_max;

  // stimulus state
  int                        started;
  int                        current;
  int                        beat_index;
  int                        gap_left;
  logic    [      SEQ_W-1:0] next_seq;
  int                        stall_left;
  int                        calm_left;
  int                        reset_left;
  logic                      draining;
  int                        drain_count;
  int                        target_burst;
  int                        release_cycle;
  logic                      filling;
  int                        current_of_input;
  int                        input_index;
  int                        dec_of_input;
  logic    [            2:0] cur_events;
  logic                      cur_keep;

  function automatic int pick(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("FAIL %s cycle %0d: %s", name, now, message);
  endfunction

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // rotation model: j^rot, with -512 negated to 511
  function automatic sym_t neg_sat(input sym_t value);
    int wide;
    wide = -int'(value);
    if (wide > SYM_MAX) wide = SYM_MAX;
    return sym_t'(wide);
  endfunction

  function automatic cplx_t turn(input cplx_t value, input logic [1:0] rot);
    cplx_t result;
    case (rot)
      2'd0: result = value;
      2'd1: begin
        result.i = neg_sat(value.q);
        result.q = value.i;
      end
      2'd2: begin
        result.i = neg_sat(value.i);
        result.q = neg_sat(value.q);
      end
      default: begin
        result.i = value.q;
        result.q = neg_sat(value.i);
      end
    endcase
    return result;
  endfunction

  function automatic beat_t expected_data(input expect_t item, input sync_dec_t decision);
    beat_t result;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(item.lanes)) begin
        result.x[lane] = turn(item.data.x[lane], decision.rot_x);
        result.y[lane] = turn(item.data.y[lane], decision.rot_y);
      end else begin
        result.x[lane] = '0;
        result.y[lane] = '0;
      end
    end
    return result;
  endfunction

  function automatic logic [TUSER_OUT_W-1:0] expected_user(input expect_t item,
                                                           input burst_t burst);
    tuser_out_raw_t user;
    user = '0;
    user.src = burst.src;
    user.seq = burst.seq;
    user.first = item.head;
    user.lanes = item.lanes;
    if (item.last) begin
      user.rec.res = item.rec.res;
      user.rec.slips = item.rec.slips;
      user.rec.found_x = burst.dec.found_x;
      user.rec.rot_x = burst.dec.rot_x;
      user.rec.found_y = burst.dec.found_y;
      user.rec.rot_y = burst.dec.rot_y;
      user.rec.bad_trunc = item.bad_trunc;
      user.rec.bad_overrun = item.bad_overrun;
      user.rec.bad = item.bad_trunc || item.bad_overrun;
    end
    return TUSER_OUT_W'(user);
  endfunction

  function automatic beat_t random_beat();
    logic [BEAT_W-1:0] bits;
    beat_t beat;
    for (int word = 0; word < WORDS; word++) begin
      bits[word*32+:32] = $urandom();
    end
    beat = beat_t'(bits);

    // corner values for the saturating negation
    if ($urandom_range(0, 7) == 0) begin
      for (int lane = 0; lane < LANES; lane += 3) begin
        beat.x[lane].i = sym_t'(SYM_MIN);
        beat.y[lane].q = sym_t'(SYM_MIN);
      end
    end
    return beat;
  endfunction

  // decision timing: after the first beat, no later than the sync unit may answer
  function automatic void plan_decision(input int index);
    int first;
    int deadline;
    int earliest;
    int word_end;
    int last;
    first = bursts[index].first_cycle;
    word_end = first + (bursts[index].offset + 1) * WORD_BEATS - 1;
    deadline = ((word_end < first + bursts[index].length - 1) ? word_end
                : first + bursts[index].length - 1) + SYNC_LAT;
    earliest = first + 1;
    if (index > 0 && !bursts[index-1].aborted && bursts[index-1].dec_cycle + 1 > earliest) begin
      earliest = bursts[index-1].dec_cycle + 1;
    end
    if (dec_mode == "late") begin
      bursts[index].dec_cycle = (deadline > earliest) ? deadline : earliest;
    end else if (dec_mode == "edge") begin
      // corners: first chance, the last beat, the cycle after it and the deadline
      last = first + bursts[index].length - 1;
      case (pick(
          0, 3
      ))
        0: bursts[index].dec_cycle = earliest;
        1: bursts[index].dec_cycle = last;
        2: bursts[index].dec_cycle = last + 1;
        default: bursts[index].dec_cycle = deadline;
      endcase
      if (bursts[index].dec_cycle > deadline) bursts[index].dec_cycle = deadline;
      if (bursts[index].dec_cycle < earliest) bursts[index].dec_cycle = earliest;
    end else begin
      bursts[index].dec_cycle = pick(earliest, deadline);
    end
    if (bursts[index].dec_cycle > deadline) begin
      fail($sformatf("decision plan of burst %0d misses its deadline", index));
    end
    dec_queue.push_back(index);
  endfunction

  function automatic void new_burst(input int start_cycle);
    burst_t burst;
    burst.seq = next_seq;
    next_seq = next_seq + 1'b1;
    burst.src = SRC_W'($urandom());
    burst.offset = (offset_arg >= 0) ? offset_arg : pick(0, S_MAX);
    burst.length = pick(len_min, len_max);
    burst.first_cycle = start_cycle;
    burst.dec.seq = burst.seq;
    burst.dec.found_x = ($urandom_range(0, 9) < 7);
    burst.dec.rot_x = burst.dec.found_x ? 2'($urandom()) : 2'd0;
    burst.dec.found_y = ($urandom_range(0, 9) < 7);
    burst.dec.rot_y = burst.dec.found_y ? 2'($urandom()) : 2'd0;
    burst.dec_seen = 1'b0;
    burst.dec_arrival = 0;
    burst.kept = 0;
    burst.dropped = 0;
    burst.trunc = 1'b0;
    burst.open = 1'b1;
    burst.aborted = 1'b0;
    if (ready_mode == "drop20" && filling && target_burst < 0 && (BUF_DEPTH - used) == 0) begin
      burst.length  = DROP_LENGTH;
      target_burst  = bursts.size();
      release_cycle = start_cycle + DROP_HEAD - 2;
    end
    bursts.push_back(burst);
    plan_decision(bursts.size() - 1);
  endfunction

  // beat of the current burst
  task automatic drive_beat();
    pipe_side_t side;
    logic last;
    logic [LANE_CNT_W-1:0] lanes;
    int roll;
    last = (beat_index == bursts[current].length - 1);
    side = pipe_side_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    side.side.first = (beat_index == 0);
    side.side.last = last;
    if (beat_index == 0) begin
      side.side.src = bursts[current].src;
      side.side.seq = bursts[current].seq;
    end
    roll  = pick(0, 9);
    lanes = LANE_CNT_W'(LANES);
    if (roll < 3) lanes = LANE_CNT_W'(pick(1, LANES - 1));
    else if (roll == 3) lanes = '0;
    else if (roll == 4) lanes = LANE_CNT_W'(pick(LANES + 1, (1 << LANE_CNT_W) - 1));
    if (last) side.side.lanes = lanes;
    side.side.trunc = last ? ($urandom_range(0, 4) == 0) : ($urandom_range(0, 49) == 0);
    in_valid <= 1'b1;
    in_data  <= random_beat();
    in_side  <= side;
  endtask

  // input model, one cycle
  task automatic model_input();
    int free;
    logic drop;
    logic last;
    int index;
    expect_t item;
    logic [2:0] events;
    events   = '0;
    cur_keep = 1'b0;
    if (in_valid) begin
      index = current_of_input;
      free  = BUF_DEPTH - used;
      last  = in_side.side.last;
      drop  = last ? (free == 0) : (free <= 1);
      if (in_side.side.first) begin
        check(bursts[index].first_cycle == now, "burst bookkeeping");
      end
      bursts[index].trunc = bursts[index].trunc || in_side.side.trunc;
      if (drop) begin
        bursts[index].dropped++;
        drops_total++;
        events[0] = 1'b1;
        if (no_drop != 0) fail($sformatf("beat %0d of burst %0d dropped", input_index, index));
      end else begin
        item.burst = index;
        item.index = input_index;
        item.data  = in_data;
        item.lanes = LANE_CNT_W'(LANES);
        if (last && in_side.side.lanes != '0 && int'(in_side.side.lanes) < LANES) begin
          item.lanes = in_side.side.lanes;
        end
        item.head = (bursts[index].kept == 0);
        item.last = last;
        item.rec = in_side.rec;
        item.bad_trunc = bursts[index].trunc;
        item.bad_overrun = (bursts[index].dropped != 0);
        item.arrival = now;
        expected.push_back(item);
        bursts[index].kept++;
        cur_keep = 1'b1;
      end
      if (last) begin
        bursts[index].open = 1'b0;
        if (bursts[index].dropped != 0) begin
          events[1] = 1'b1;
          overrun_total++;
        end
        if (bursts[index].kept == 0) begin
          events[2] = 1'b1;
          lost_total++;
        end
      end
    end
    cur_events = events;
  endtask

  // decision model, one cycle
  task automatic model_decision();
    if (dec_valid) begin
      int index;
      index = dec_of_input;
      bursts[index].dec_seen = 1'b1;
      bursts[index].dec_arrival = now;
    end
  endtask

  // output checks, one cycle
  task automatic model_output();
    expect_t item;
    burst_t  burst;
    if (prev_stalled) begin
      check(out_valid, "tvalid dropped before acceptance");
      check(out_data == prev_data && out_user == prev_user && out_last == prev_last,
            "output changed before acceptance");
    end
    if (!out_valid) return;
    if (expected.size() == 0) begin
      fail("output beat with none expected");
      return;
    end
    item  = expected[0];
    burst = bursts[item.burst];
    if (item.head) begin
      check(burst.dec_seen && burst.dec_arrival < now, $sformatf(
            "head of burst %0d left before its decision", item.burst));
    end
    check(out_data == expected_data(item, burst.dec), $sformatf(
          "data of burst %0d beat %0d", item.burst, item.index));
    check(out_user == expected_user(item, burst), $sformatf(
          "tuser of burst %0d beat %0d: got %h expected %h",
          item.burst,
          item.index,
          out_user,
          expected_user(
              item, burst
          )
          ));
    check(out_last == item.last, $sformatf("tlast of burst %0d beat %0d", item.burst, item.index));

    // decision to head, where neither the previous burst nor the beat itself held it back
    if (item.head && out_ready && last_out < burst.dec_arrival && item.arrival < burst.dec_arrival
        && now - burst.dec_arrival > head_lag_max) begin
      head_lag_max = now - burst.dec_arrival;
    end

    // with tready always high the read side keeps pace
    if (ready_mode == "high") begin
      int bound;
      bound = item.arrival + HEAD_LAG;
      if (item.head && burst.dec_arrival + HEAD_LAG > bound) bound = burst.dec_arrival + HEAD_LAG;
      if (last_out + 1 > bound) bound = last_out + 1;
      check(now <= bound, $sformatf(
            "burst %0d beat %0d late: cycle %0d, bound %0d", item.burst, item.index, now, bound));
    end

    if (out_ready) begin
      void'(expected.pop_front());
      beats_out++;
      last_out = now;
    end
  endtask

  task automatic check_events();
    logic [2:0] seen;
    seen = {ev_lost, ev_overrun, ev_dropped};
    check(seen == event_pipe[EVENT_LAT-1], $sformatf(
          "events %b expected %b", seen, event_pipe[EVENT_LAT-1]));
    for (int stage = EVENT_LAT - 1; stage > 0; stage--) begin
      event_pipe[stage] = event_pipe[stage-1];
    end
    event_pipe[0] = cur_events;
  endtask

  // abandon everything in flight at a reset
  task automatic model_reset();
    for (int index = 0; index < bursts.size(); index++) begin
      if (bursts[index].open || !bursts[index].dec_seen) begin
        bursts[index].aborted = 1'b1;
        bursts[index].open = 1'b0;
      end
    end
    expected.delete();
    dec_queue.delete();
    used = 0;
    next_seq = '0;
    gap_left = 0;
    beat_index = 0;
    current = -1;
    prev_stalled = 1'b0;
    for (int stage = 0; stage < EVENT_LAT; stage++) event_pipe[stage] = '0;
  endtask

  // ready pattern
  function automatic logic next_ready();
    if (draining) return 1'b1;
    case (ready_mode)
      "high":   return 1'b1;
      "random": return ($urandom_range(0, 99) < ready_pct);
      "drop20": begin
        if (now < 200) return 1'b1;
        if (target_burst >= 0 && now + 1 >= release_cycle) return 1'b1;
        filling = 1'b1;
        return 1'b0;
      end
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        if (calm_left > 0) begin
          calm_left--;
          return 1'b1;
        end
        stall_left = pick(stall_min, stall_max) - 1;
        calm_left  = pick(stall_gap, stall_gap * 2);
        return 1'b0;
      end
    endcase
  endfunction

  // stimulus for the next cycle
  task automatic drive_next();
    logic start_reset;
    start_reset = (reset_at > 0 && now + 1 == reset_at);
    if (start_reset) reset_left = RESET_CYCLES;
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      in_valid <= 1'b0;
      dec_valid <= 1'b0;
      out_ready <= 1'($urandom_range(0, 1));
      if (start_reset) model_reset();
      return;
    end
    rst_n <= 1'b1;
    out_ready <= next_ready();

    // beats
    in_valid <= 1'b0;
    current_of_input = -1;
    if (current >= 0 && beat_index < bursts[current].length) begin
      current_of_input = current;
      input_index = beat_index;
      drive_beat();
      beat_index++;
      if (beat_index == bursts[current].length) begin
        gap_left = pick(gap_min, gap_max);
        if (bursts[current].length + gap_left < START_SPACING) begin
          gap_left = START_SPACING - bursts[current].length;
        end
      end
    end else if (gap_left > 0) begin
      gap_left--;
    end else if (started < burst_total) begin
      new_burst(now + 1);
      started++;
      current = bursts.size() - 1;
      beat_index = 0;
      current_of_input = current;
      input_index = 0;
      drive_beat();
      beat_index++;
      if (beat_index == bursts[current].length) begin
        gap_left = pick(gap_min, gap_max);
        if (bursts[current].length + gap_left < START_SPACING) begin
          gap_left = START_SPACING - bursts[current].length;
        end
      end
    end

    // decisions
    dec_valid <= 1'b0;
    dec_of_input = -1;
    if (dec_queue.size() != 0 && bursts[dec_queue[0]].dec_cycle == now + 1) begin
      dec_of_input = dec_queue.pop_front();
      dec_valid <= 1'b1;
      dec <= bursts[dec_of_input].dec;
    end else if (dec_queue.size() != 0 && bursts[dec_queue[0]].dec_cycle <= now) begin
      fail("decision schedule out of order");
    end else begin
      dec <= sync_dec_t'($urandom());
    end
  endtask

  // one cycle of the testbench
  always @(posedge clk) begin
    if (rst_n) begin
      model_input();
      model_decision();
      model_output();
      check_events();
      used = used + (cur_keep ? 1 : 0) - ((out_valid && out_ready) ? 1 : 0);
      if (used > used_max) used_max = used;
      check(used <= BUF_DEPTH, "model buffer count");
      prev_stalled = out_valid && !out_ready;
      prev_data = out_data;
      prev_user = out_user;
      prev_last = out_last;
    end else begin
      check(!out_valid, "tvalid during reset");
      prev_stalled = 1'b0;
    end
    drive_next();
    now++;
    if (started == burst_total && current >= 0 && beat_index >= bursts[current].length
        && gap_left == 0 && !draining) begin
      draining = 1'b1;
    end
    if (draining) drain_count++;
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "egress";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bursts=%d", burst_total)) burst_total = 200;
    if (!$value$plusargs("len_min=%d", len_min)) len_min = 1;
    if (!$value$plusargs("len_max=%d", len_max)) len_max = 40;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 2;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 6;
    if (!$value$plusargs("offset=%d", offset_arg)) offset_arg = -1;
    if (!$value$plusargs("dec=%s", dec_mode)) dec_mode = "random";
    if (!$value$plusargs("ready=%s", ready_mode)) ready_mode = "high";
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("stall_min=%d", stall_min)) stall_min = STALL_MAX;
    if (!$value$plusargs("stall_max=%d", stall_max)) stall_max = STALL_MAX;
    if (!$value$plusargs("stall_gap=%d", stall_gap)) stall_gap = 800;
    if (!$value$plusargs("no_drop=%d", no_drop)) no_drop = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    void'($urandom(seed));
    if (dec_mode != "random" && dec_mode != "late" && dec_mode != "edge") begin
      $display("FAIL %s unknown decision mode %s", name, dec_mode);
      $fatal(1, "bad plusarg");
    end
    if (ready_mode != "high" && ready_mode != "random" && ready_mode != "drop20"
        && ready_mode != "stall32" && ready_mode != "long") begin
      $display("FAIL %s unknown ready mode %s", name, ready_mode);
      $fatal(1, "bad plusarg");
    end

    used = 0;
    used_max = 0;
    checks = 0;
    errors = 0;
    now = 0;
    last_out = -100;
    prev_stalled = 1'b0;
    drops_total = 0;
    lost_total = 0;
    overrun_total = 0;
    beats_out = 0;
    head_lag_max = 0;
    started = 0;
    current = -1;
    beat_index = 0;
    gap_left = 0;
    next_seq = '0;
    stall_left = 0;
    calm_left = stall_gap;
    reset_left = RESET_CYCLES;
    draining = 1'b0;
    drain_count = 0;
    target_burst = -1;
    release_cycle = 0;
    filling = 1'b0;
    current_of_input = -1;
    dec_of_input = -1;
    for (int stage = 0; stage < EVENT_LAT; stage++) event_pipe[stage] = '0;

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    in_side = '0;
    dec_valid = 1'b0;
    dec = '0;
    out_ready = 1'b0;

    while (!draining) @(posedge clk);
    while ((expected.size() != 0 || dec_queue.size() != 0) && drain_count <= DRAIN_LIMIT) begin
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    end_test();
  end

  // end of test
  task automatic end_test();
    int kept_bursts;
    check(expected.size() == 0, $sformatf("%0d beats never left", expected.size()));
    check(dec_queue.size() == 0, "decisions left undelivered");
    check(!out_valid, "output still valid at the end");
    kept_bursts = 0;
    for (int index = 0; index < bursts.size(); index++) begin
      if (!bursts[index].aborted && bursts[index].kept != 0) kept_bursts++;
    end
    if (ready_mode == "drop20") begin
      check(target_burst >= 0, "the drop scenario never started");
      if (target_burst >= 0) begin
        check(bursts[target_burst].dropped == DROP_HEAD, $sformatf(
              "target burst lost %0d beats", bursts[target_burst].dropped));
        check(bursts[target_burst].kept == DROP_LENGTH - DROP_HEAD, "target burst kept count");
        check(target_burst + 3 < bursts.size() && bursts[bursts.size()-1].kept != 0,
              "no traffic after the target burst");
      end
    end
    if (reset_at > 0) check(now > reset_at, "reset not reached");
    if (ready_mode == "high") begin
      $display("%s: a waiting head left at most %0d cycles after its decision", name, head_lag_max);
    end
    $display(
        "%s: %0d bursts (%0d with output), %0d beats out, %0d dropped, %0d overrun, %0d lost, buffer peak %0d of %0d",
        name, bursts.size(), kept_bursts, beats_out, drops_total, overrun_total, lost_total,
        used_max, BUF_DEPTH);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1, "egress test failed");
    end
  endtask

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("bursts=%d", limit)) limit = 200;
    limit = limit * 200 + 20000;
    repeat (limit) @(posedge clk);
    $display("FAIL %s watchdog after %0d cycles", name, limit);
    $fatal(1, "watchdog");
  end

endmodule
