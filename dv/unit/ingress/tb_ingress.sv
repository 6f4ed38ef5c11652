module tb;
  import bcr_pkg::*;

  localparam int ERRORS_SHOWN = 20;
  localparam int DRAIN_CYCLES = DELAY_BEATS + 16;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int WIN_BEATS_CAP = N_MAX / LANES;
  localparam int LANE_CODES = 1 << LANE_CNT_W;
  localparam int SEQ_MOD = 1 << SEQ_W;
  localparam int TAP_LATENCY = 2;
  localparam int EVENT_LATENCY = 2;

  typedef struct {
    bit                    rst;
    bit                    valid;
    bit                    start;
    bit                    tlast;
    logic [LANE_CNT_W-1:0] lanes;
    logic [SRC_W-1:0]      src;
    est_cfg_t              cfg;
    logic [SLOTS-1:0]      slot_mask;
  } port_t;

  typedef struct {
    int    cycle;
    beat_t data;
    side_t side;
  } line_item_t;

  typedef struct {
    int        cycle;
    beat_t     data;
    tap_side_t side;
  } tap_item_t;

  typedef struct {
    int    cycle;
    desc_t desc;
  } desc_item_t;

  typedef struct {
    int                cycle;
    logic [SLOT_W-1:0] slot;
  } alloc_item_t;

  // dut
  logic                   clk;
  logic                   rst_n;
  logic                   s_tvalid;
  beat_t                  s_tdata;
  tuser_in_t              s_tuser;
  logic                   s_tlast;
  est_cfg_t               est_cfg;
  logic      [  TS_W-1:0] now;
  logic      [ SLOTS-1:0] slot_free;
  logic                   alloc_valid;
  logic      [SLOT_W-1:0] alloc_slot;
  logic                   tap_valid;
  beat_t                  tap_data;
  tap_side_t              tap_side;
  logic                   desc_valid;
  desc_t                  desc;
  logic                   dl_valid;
  beat_t                  dl_data;
  side_t                  dl_side;
  logic                   ev_burst_in;
  logic                   ev_framing_err;
  logic                   ev_truncated;

  bcr_ingress u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_tvalid      (s_tvalid),
      .i_s_tdata       (s_tdata),
      .i_s_tuser       (s_tuser),
      .i_s_tlast       (s_tlast),
      .i_est_cfg       (est_cfg),
      .o_now           (now),
      .i_slot_free     (slot_free),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_slot    (alloc_slot),
      .o_tap_valid     (tap_valid),
      .o_tap_data      (tap_data),
      .o_tap_side      (tap_side),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .o_dl_valid      (dl_valid),
      .o_dl_data       (dl_data),
      .o_dl_side       (dl_side),
      .o_ev_burst_in   (ev_burst_in),
      .o_ev_framing_err(ev_framing_err),
      .o_ev_truncated  (ev_truncated)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // run state
  string       name;
  string       test;
  int unsigned seed;
  int          random_cycles;
  bit          scarce_slots;
  int          reset_rate;
  int          cycle;
  int          cycle_limit;
  int          checks;
  int          errors;
  port_t       stim          [$];

  function automatic void fail(string message);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // stimulus
  est_cfg_t gen_cfg;
  logic [SLOTS-1:0] gen_mask;
  int gen_src;

  function automatic est_cfg_t random_cfg();
    est_cfg_t cfg;
    cfg.n   = N_W'(N_MIN + N_STEP * $urandom_range(0, (N_MAX - N_MIN) / N_STEP));
    cfg.m   = M_W'($urandom_range(1, M_MAX));
    cfg.thr = THR_W'($urandom);
    return cfg;
  endfunction

  function automatic est_cfg_t fixed_cfg(int n, int m);
    est_cfg_t cfg;
    cfg.n   = N_W'(n);
    cfg.m   = M_W'(m);
    cfg.thr = THR_W'(THR_RESET);
    return cfg;
  endfunction

  function automatic void push_cycle(bit rst, bit valid, bit start, bit tlast, int lanes);
    port_t port;
    port.rst       = rst;
    port.valid     = valid;
    port.start     = start;
    port.tlast     = tlast;
    port.lanes     = LANE_CNT_W'(lanes);
    port.src       = start ? SRC_W'(gen_src) : SRC_W'($urandom);
    port.cfg       = gen_cfg;
    port.slot_mask = gen_mask;
    stim.push_back(port);
  endfunction

  function automatic void idle(int count);
    repeat (count) push_cycle(1'b0, 1'b0, 1'b0, 1'b0, 0);
  endfunction

  function automatic void beat(bit start, bit tlast, int lanes);
    push_cycle(1'b0, 1'b1, start, tlast, lanes);
  endfunction

  function automatic void reset(int count, bit busy);
    repeat (count) push_cycle(1'b1, busy, busy, busy, 0);
  endfunction

  // a burst of length beats, with tlast on the last one when closed
  function automatic void burst(int length, int lanes, bit closed);
    gen_src = (gen_src + 37) % SRCS;
    for (int index = 0; index < length; index++) begin
      beat(index == 0, closed && (index == length - 1), (index == length - 1) ? lanes : 0);
    end
  endfunction

  function automatic void directed();
    int win;
    gen_cfg  = fixed_cfg(N_MIN, M_RESET);
    gen_mask = '1;
    gen_src  = 1;
    win      = N_MIN / LANES;

    reset(4, 1'b0);
    // a start in the first cycle after reset
    burst(3, LANES, 1'b1);
    idle(2);
    reset(2, 1'b1);
    // a stray beat in the first cycle after reset, then a burst
    beat(1'b0, 1'b0, 0);
    beat(1'b1, 1'b1, 5);
    idle(4);

    // lengths around the window, partial and full last beats, two idle apart
    for (int length = 1; length <= win + 3; length++) begin
      burst(length, LANES, 1'b1);
      idle(2);
      burst(length, 1 + (length * 7) % LANES, 1'b1);
      idle(2);
    end
    burst(win, 0, 1'b1);
    idle(2);
    burst(win + 1, LANES + 1, 1'b1);
    idle(2);
    burst(2, LANE_CODES - 1, 1'b1);
    idle(2);
    burst(1, LANES - 1, 1'b1);
    idle(5);

    // full window at N_MAX, then N changing inside a burst
    gen_cfg = fixed_cfg(N_MAX, M_MAX);
    burst(WIN_BEATS_CAP + 2, 3, 1'b1);
    idle(2);
    gen_cfg = fixed_cfg(N_MAX, 1);
    beat(1'b1, 1'b0, 0);
    gen_cfg = fixed_cfg(N_MIN, 2);
    repeat (WIN_BEATS_CAP) beat(1'b0, 1'b0, 0);
    beat(1'b0, 1'b1, 9);
    idle(3);
    gen_cfg = fixed_cfg((N_MAX > N_MIN) ? N_MIN + N_STEP : N_MIN, 3);

    // starts exactly three cycles apart, closed and open
    repeat (5) burst(3, LANES, 1'b1);
    repeat (4) burst(3, 7, 1'b0);
    idle(1);
    repeat (3) begin
      burst(1, 4, 1'b1);
      idle(2);
    end
    idle(4);

    // a start one cycle after an accepted start, with its beats up to its tlast
    burst(1, 2, 1'b1);
    burst(4, 6, 1'b1);
    idle(3);
    // the same while the first burst is open
    burst(1, 2, 1'b0);
    burst(4, 6, 1'b1);
    idle(3);
    // a start two cycles after, ended by the next accepted start
    burst(2, 2, 1'b0);
    burst(6, 6, 1'b0);
    burst(3, 11, 1'b1);
    idle(3);
    // two rejected starts in a row, one of them a single-beat burst
    burst(1, 3, 1'b0);
    burst(1, 3, 1'b1);
    burst(1, 3, 1'b0);
    beat(1'b0, 1'b0, 0);
    beat(1'b1, 1'b1, 1);
    idle(3);
    // an idle cycle inside a rejected burst
    burst(1, 1, 1'b1);
    beat(1'b1, 1'b0, 0);
    idle(1);
    beat(1'b0, 1'b0, 0);
    beat(1'b0, 1'b1, 3);
    beat(1'b0, 1'b0, 0);
    idle(3);

    // an idle cycle inside a burst, then beats with no open burst
    burst(3, LANES, 1'b0);
    idle(1);
    beat(1'b0, 1'b0, 0);
    beat(1'b0, 1'b0, 0);
    beat(1'b0, 1'b1, 8);
    idle(2);
    burst(3, LANES, 1'b1);
    beat(1'b0, 1'b0, 0);
    beat(1'b0, 1'b1, 8);
    idle(3);
    burst(win + 2, LANES, 1'b0);
    idle(1);
    burst(win - 1, 3, 1'b0);
    idle(4);

    // reset in mid-burst, the burst is not resumed
    burst(win + 3, LANES, 1'b0);
    reset(2, 1'b1);
    repeat (3) beat(1'b0, 1'b0, 0);
    beat(1'b0, 1'b1, 4);
    burst(2, 4, 1'b1);
    idle(3);
    // reset one and two cycles after a start, and just after a window's last beat
    burst(1, 4, 1'b0);
    reset(1, 1'b0);
    burst(2, 4, 1'b0);
    reset(1, 1'b1);
    burst(win, 4, 1'b0);
    reset(1, 1'b0);
    beat(1'b1, 1'b0, 0);
    idle(1);
    reset(3, 1'b1);
    burst(2, LANES, 1'b1);
    idle(DELAY_BEATS - 5);
    reset(1, 1'b0);
    idle(2);

    // slot availability
    for (int mask = 0; mask < (1 << SLOTS); mask++) begin
      gen_mask = SLOTS'(mask);
      repeat (3) begin
        burst(2, LANES, 1'b1);
        idle(2);
        burst(win + 1, 5, 1'b1);
        idle(1);
      end
    end
    gen_mask = '1;

    // sequence numbers wrap, bursts two idle beats apart
    repeat (SEQ_MOD + 20) begin
      burst(1, 1 + $urandom_range(0, LANES - 1), 1'b1);
      idle(2);
    end
    idle(4);
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 25) return $urandom_range(1, 3);
    if (pick < 75) return $urandom_range(4, WIN_BEATS_CAP + 2);
    return $urandom_range(WIN_BEATS_CAP, 3 * WIN_BEATS_CAP);
  endfunction

  function automatic int random_lanes();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) return LANES;
    if (pick < 50) return 0;
    if (pick < 60) return $urandom_range(0, LANE_CODES - 1);
    return $urandom_range(1, LANES);
  endfunction

  function automatic int random_gap();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 25) return 0;
    if (pick < 35) return 1;
    if (pick < 60) return 2;
    if (pick < 90) return $urandom_range(3, 12);
    return $urandom_range(13, 200);
  endfunction

  function automatic logic [SLOTS-1:0] random_mask();
    int pick;
    pick = $urandom_range(0, 99);
    if (scarce_slots) begin
      return (pick < 50) ? '0 : SLOTS'($urandom_range(1, (1 << SLOTS) - 1));
    end
    if (pick < 70) return '1;
    if (pick < 85) return SLOTS'($urandom_range(1, (1 << SLOTS) - 2));
    return '0;
  endfunction

  function automatic void random_traffic(int total);
    int length;
    int lanes;
    int pick;
    bit start;
    bit tlast;
    gen_cfg  = random_cfg();
    gen_mask = '1;
    gen_src  = 0;
    reset(3, 1'b0);
    while (stim.size() < total) begin
      pick = $urandom_range(0, 999);
      if (pick < reset_rate) begin
        reset($urandom_range(1, 3), 1'(($urandom_range(0, 1))));
      end else if (pick < 40) begin
        repeat ($urandom_range(1, 3)) beat(1'b0, 1'($urandom_range(0, 1)), random_lanes());
      end else begin
        length  = random_length();
        lanes   = random_lanes();
        gen_src = $urandom_range(0, SRCS - 1);
        for (int index = 0; index < length; index++) begin
          pick = $urandom_range(0, 999);
          if (pick < 10) begin
            idle(1);
          end else if (pick < 10 + reset_rate) begin
            reset(1, 1'b1);
          end else if (pick < 30 && index > 0) begin
            gen_cfg = random_cfg();
          end
          if ($urandom_range(0, 99) < 3) begin
            gen_mask = random_mask();
          end
          start = (index == 0) || ($urandom_range(0, 999) < 8);
          tlast = (index == length - 1) && ($urandom_range(0, 99) < 90);
          beat(start, tlast, (index == length - 1) ? lanes : random_lanes());
        end
      end
      if ($urandom_range(0, 99) < 20) begin
        gen_cfg = random_cfg();
      end
      if ($urandom_range(0, 99) < 5) begin
        gen_mask = random_mask();
      end
      idle(random_gap());
    end
  endfunction

  // slot state of the estimator, freed after a random hold
  int slot_hold[SLOTS];

  function automatic logic [SLOTS-1:0] slots_now(logic [SLOTS-1:0] mask);
    logic [SLOTS-1:0] free;
    for (int slot = 0; slot < SLOTS; slot++) begin
      free[slot] = (slot_hold[slot] == 0) && mask[slot];
    end
    return free;
  endfunction

  function automatic void slots_step(bit rst);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (rst) begin
        slot_hold[slot] = 0;
      end else if (slot_hold[slot] > 0) begin
        slot_hold[slot]--;
      end
    end
    if (!rst && alloc_valid === 1'b1) begin
      slot_hold[alloc_slot] = $urandom_range(3, 150);
    end
  endfunction

  // reference model
  line_item_t  line_q            [$];
  tap_item_t   tap_q             [$];
  desc_item_t  desc_q            [$];
  alloc_item_t alloc_q           [$];
  int          burst_q           [$];
  int          framing_q         [$];
  int          trunc_q           [$];

  bit          model_ready;
  int          model_now;
  bit          model_open;
  bit          model_discard;
  bit          model_started;
  int          model_last_start;
  int          model_seq;

  int          burst_seq;
  int          burst_src;
  est_cfg_t    burst_cfg;
  int          burst_time;
  bit          burst_admit;
  int          burst_slot;
  bit          burst_pending;
  int          burst_beats;

  // scenario counts
  int          seen_bursts;
  int          seen_rejected;
  int          seen_stray;
  int          seen_trunc;
  int          seen_reset_open;
  int          seen_refused;
  int          seen_upper_slot;
  int          seen_partial;
  int          seen_short_window;
  int          seen_full_window;
  int          seen_wraps;

  bit          held;
  int          held_cycle;
  beat_t       held_data;
  bit          held_tlast;
  int          held_lanes;
  bit          held_first;
  int          held_index;

  function automatic void model_reset(int now_cycle);
    while (line_q.size() > 0 && line_q[$].cycle > now_cycle) void'(line_q.pop_back());
    while (tap_q.size() > 0 && tap_q[$].cycle > now_cycle) void'(tap_q.pop_back());
    while (desc_q.size() > 0 && desc_q[$].cycle > now_cycle) void'(desc_q.pop_back());
    while (alloc_q.size() > 0 && alloc_q[$].cycle > now_cycle) void'(alloc_q.pop_back());
    while (burst_q.size() > 0 && burst_q[$] > now_cycle) void'(burst_q.pop_back());
    while (framing_q.size() > 0 && framing_q[$] > now_cycle) void'(framing_q.pop_back());
    while (trunc_q.size() > 0 && trunc_q[$] > now_cycle) void'(trunc_q.pop_back());
    if (model_open && model_ready) seen_reset_open++;
    model_ready   = 1'b1;
    model_now     = 0;
    model_open    = 1'b0;
    model_discard = 1'b0;
    model_started = 1'b0;
    model_seq     = 0;
    burst_pending = 1'b0;
    held          = 1'b0;
  endfunction

  function automatic void model_finish_held(bit next_valid, bit next_start);
    bit        last;
    bit        trunc;
    int        win_beats;
    bit        in_window;
    bit        window_end;
    side_t     side;
    tap_side_t tap;
    desc_t     item;

    last       = held_tlast || !next_valid || next_start;
    trunc      = last && !held_tlast;
    win_beats  = int'(burst_cfg.n) / LANES;
    in_window  = held_index < win_beats;
    window_end = in_window && (last || held_index == win_beats - 1);

    side.first = held_first;
    side.last  = last;
    side.lanes = LANE_CNT_W'(held_lanes);
    side.src   = SRC_W'(burst_src);
    side.seq   = SEQ_W'(burst_seq);
    side.trunc = trunc;
    line_q.push_back('{held_cycle + DELAY_BEATS, held_data, side});

    if (in_window && burst_admit) begin
      tap.first   = held_first;
      tap.last    = window_end;
      tap.lanes   = LANE_CNT_W'(held_lanes);
      tap.slot    = SLOT_W'(burst_slot);
      tap.seq     = SEQ_W'(burst_seq);
      tap.cfg     = burst_cfg;
      tap.t_first = TS_W'(burst_time);
      tap_q.push_back('{held_cycle + TAP_LATENCY, held_data, tap});
    end

    if (window_end) begin
      item.admitted = burst_admit;
      item.cfg      = burst_cfg;
      item.n_eff    = N_W'(held_index * LANES + held_lanes);
      item.src      = SRC_W'(burst_src);
      item.seq      = SEQ_W'(burst_seq);
      desc_q.push_back('{held_cycle + TAP_LATENCY, item});
    end

    if (held_first) begin
      burst_q.push_back(held_cycle + EVENT_LATENCY);
      seen_bursts++;
    end
    if (trunc) begin
      trunc_q.push_back(held_cycle + EVENT_LATENCY);
      seen_trunc++;
    end
    if (last && held_lanes != LANES) seen_partial++;
    if (window_end && item.n_eff == burst_cfg.n) seen_full_window++;
    if (window_end && item.n_eff != burst_cfg.n) seen_short_window++;
    held = 1'b0;
  endfunction

  function automatic void model_hold(int now_cycle, bit first, bit tlast, int lanes);
    held        = 1'b1;
    held_cycle  = now_cycle;
    held_data   = s_tdata;
    held_tlast  = tlast;
    held_first  = first;
    held_index  = first ? 0 : burst_beats;
    held_lanes  = (tlast && lanes >= 1 && lanes <= LANES) ? lanes : LANES;
    burst_beats = held_index + 1;
  endfunction

  // one cycle of the port, with the inputs as driven in that cycle
  function automatic void model_step(int now_cycle, port_t port, logic [SLOTS-1:0] free);
    if (port.rst) begin
      model_reset(now_cycle);
      return;
    end
    if (!model_ready) begin
      return;
    end

    // admission uses the slots one cycle after the first beat
    if (burst_pending) begin
      burst_pending = 1'b0;
      burst_admit   = |free;
      burst_slot    = 0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (free[slot]) burst_slot = slot;
      end
      if (burst_admit) begin
        alloc_q.push_back('{now_cycle + 1, SLOT_W'(burst_slot)});
      end else begin
        seen_refused++;
      end
      if (burst_slot != 0) seen_upper_slot++;
    end

    if (held) begin
      model_finish_held(port.valid, port.start);
    end

    if (!port.valid) begin
      model_open = 1'b0;
    end else if (port.start) begin
      if (!model_started || now_cycle - model_last_start >= START_SPACING) begin
        model_started    = 1'b1;
        model_last_start = now_cycle;
        model_open       = !port.tlast;
        model_discard    = 1'b0;
        burst_seq        = model_seq;
        burst_src        = int'(port.src);
        burst_cfg        = port.cfg;
        burst_time       = model_now;
        burst_pending    = 1'b1;
        model_seq        = (model_seq + 1) % SEQ_MOD;
        if (model_seq == 0) seen_wraps++;
        model_hold(now_cycle, 1'b1, port.tlast, int'(port.lanes));
      end else begin
        framing_q.push_back(now_cycle + EVENT_LATENCY);
        seen_rejected++;
        model_open    = 1'b0;
        model_discard = !port.tlast;
      end
    end else if (model_open) begin
      model_hold(now_cycle, 1'b0, port.tlast, int'(port.lanes));
      model_open = !port.tlast;
    end else if (model_discard) begin
      model_discard = !port.tlast;
    end else begin
      framing_q.push_back(now_cycle + EVENT_LATENCY);
      seen_stray++;
    end
    model_now = (model_now + 1) % (1 << TS_W);
  endfunction

  // output checks for one cycle
  function automatic void check_events(string what, logic seen, ref int queue[$]);
    bit due;
    due = (queue.size() > 0) && (queue[0] == cycle);
    if (queue.size() > 0 && queue[0] < cycle) begin
      fail($sformatf("%s expected in cycle %0d was not checked", what, queue[0]));
      void'(queue.pop_front());
    end
    if (seen !== due) begin
      fail($sformatf("%s is %b, expected %b", what, seen, due));
    end else begin
      checks++;
    end
    if (due) begin
      void'(queue.pop_front());
    end
  endfunction

  function automatic void check_outputs();
    bit due;

    if (now !== TS_W'(model_now)) begin
      fail($sformatf("o_now %0d, expected %0d", now, model_now));
    end

    due = (line_q.size() > 0) && (line_q[0].cycle == cycle);
    if (dl_valid !== due) begin
      fail($sformatf("o_dl_valid %b, expected %b", dl_valid, due));
    end else if (due) begin
      if (dl_data !== line_q[0].data) fail("o_dl_data differs");
      else checks++;
      if (dl_side !== line_q[0].side) begin
        fail($sformatf("o_dl_side %p, expected %p", dl_side, line_q[0].side));
      end else begin
        checks++;
      end
    end
    if (due) void'(line_q.pop_front());

    due = (tap_q.size() > 0) && (tap_q[0].cycle == cycle);
    if (tap_valid !== due) begin
      fail($sformatf("o_tap_valid %b, expected %b", tap_valid, due));
    end else if (due) begin
      if (tap_data !== tap_q[0].data) fail("o_tap_data differs");
      else checks++;
      if (tap_side !== tap_q[0].side) begin
        fail($sformatf("o_tap_side %p, expected %p", tap_side, tap_q[0].side));
      end else begin
        checks++;
      end
    end
    if (due) void'(tap_q.pop_front());

    due = (desc_q.size() > 0) && (desc_q[0].cycle == cycle);
    if (desc_valid !== due) begin
      fail($sformatf("o_desc_valid %b, expected %b", desc_valid, due));
    end else if (due) begin
      if (desc !== desc_q[0].desc) begin
        fail($sformatf("o_desc %p, expected %p", desc, desc_q[0].desc));
      end else begin
        checks++;
      end
    end
    if (due) void'(desc_q.pop_front());

    due = (alloc_q.size() > 0) && (alloc_q[0].cycle == cycle);
    if (alloc_valid !== due) begin
      fail($sformatf("o_alloc_valid %b, expected %b", alloc_valid, due));
    end else if (due) begin
      if (alloc_slot !== alloc_q[0].slot) begin
        fail($sformatf("o_alloc_slot %0d, expected %0d", alloc_slot, alloc_q[0].slot));
      end else begin
        checks++;
      end
    end
    if (due) void'(alloc_q.pop_front());

    check_events("o_ev_burst_in", ev_burst_in, burst_q);
    check_events("o_ev_framing_err", ev_framing_err, framing_q);
    check_events("o_ev_truncated", ev_truncated, trunc_q);
  endfunction

  function automatic void random_beat();
    for (int word = 0; word < BEAT_W / 32; word++) begin
      s_tdata[32*word+:32] = $urandom;
    end
  endfunction

  function automatic void drive(port_t port, logic [SLOTS-1:0] free);
    rst_n    = !port.rst;
    s_tvalid = port.valid;
    s_tlast  = port.tlast;
    s_tuser.start = port.start;
    s_tuser.src   = port.src;
    s_tuser.lanes = port.lanes;
    est_cfg   = port.cfg;
    slot_free = free;
    if (port.valid) begin
      random_beat();
    end
  endfunction

  // watchdog
  int clock_count = 0;

  always @(posedge clk) begin
    clock_count++;
    if (clock_count > cycle_limit) begin
      $display("FAIL %s watchdog at clock %0d, cycle %0d", name, clock_count, cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    port_t             port;
    port_t             quiet;
    logic  [SLOTS-1:0] free;

    rst_n             = 1'b0;
    s_tvalid          = 1'b0;
    s_tdata           = '0;
    s_tuser           = '0;
    s_tlast           = 1'b0;
    est_cfg           = '0;
    slot_free         = '0;
    cycle             = 0;
    cycle_limit       = 1 << 30;
    checks            = 0;
    errors            = 0;
    model_ready       = 1'b0;
    model_now         = 0;
    held              = 1'b0;
    burst_pending     = 1'b0;
    model_open        = 1'b0;
    seen_bursts       = 0;
    seen_rejected     = 0;
    seen_stray        = 0;
    seen_trunc        = 0;
    seen_reset_open   = 0;
    seen_refused      = 0;
    seen_upper_slot   = 0;
    seen_partial      = 0;
    seen_short_window = 0;
    seen_full_window  = 0;
    seen_wraps        = 0;
    for (int slot = 0; slot < SLOTS; slot++) slot_hold[slot] = 0;

    if (!$value$plusargs("name=%s", name)) name = "ingress";
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    scarce_slots = $test$plusargs("scarce_slots");
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 2;
    void'($urandom(seed));

    if (test == "directed") begin
      directed();
    end else if (test == "random") begin
      random_traffic(random_cycles);
    end else begin
      $display("FAIL %s unknown test %s", name, test);
      $fatal(1, "unknown test");
    end
    quiet = '{
        rst: 1'b0,
        valid: 1'b0,
        start: 1'b0,
        tlast: 1'b0,
        lanes: '0,
        src: '0,
        cfg: gen_cfg,
        slot_mask: '1
    };
    repeat (DRAIN_CYCLES) stim.push_back(quiet);
    cycle_limit = stim.size() + WATCHDOG_MARGIN;
    $display("%s: test %s, seed %0d, %0d cycles, LANES %0d, DELAY_BEATS %0d", name, test, seed,
             stim.size(), LANES, DELAY_BEATS);

    while (cycle < stim.size()) begin
      @(negedge clk);
      if (model_ready) begin
        check_outputs();
      end
      port = stim[cycle];
      free = slots_now(port.slot_mask);
      slots_step(port.rst);
      drive(port, free);
      model_step(cycle, port, free);
      cycle++;
    end

    $display(
        "%s: bursts %0d, rejected starts %0d, stray beats %0d, truncated %0d, resets in a burst %0d",
        name, seen_bursts, seen_rejected, seen_stray, seen_trunc, seen_reset_open);
    $display(
        "%s: refused %0d, upper slot %0d, partial last beats %0d, full windows %0d, short windows %0d, sequence wraps %0d",
        name, seen_refused, seen_upper_slot, seen_partial, seen_full_window, seen_short_window,
        seen_wraps);
    if (seen_bursts == 0 || seen_rejected == 0 || seen_stray == 0 || seen_trunc == 0
        || seen_refused == 0 || seen_upper_slot == 0 || seen_partial == 0
        || seen_full_window == 0 || seen_short_window == 0) begin
      fail("a framing or admission case was never reached");
    end
    if (reset_rate > 0 && seen_reset_open == 0) begin
      fail("no reset came inside a burst");
    end
    if ((test == "directed" || reset_rate == 0) && seen_wraps == 0) begin
      fail("the sequence number never wrapped");
    end
    if (line_q.size() + tap_q.size() + desc_q.size() + alloc_q.size() + burst_q.size()
        + framing_q.size() + trunc_q.size() != 0) begin
      fail("expected outputs left over at the end");
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1, "test failed");
    end
  end

endmodule
