module tb;

  import bcr_pkg::*;
  import bcr_xcorr_pkg::*;

  localparam int POLS = 2;
  localparam int MAX_BURSTS = 1024;
  localparam longint WATCHDOG = 200000;

  // data patterns
  localparam int DATA_RANDOM = 0;
  localparam int DATA_QPSK = 1;
  localparam int DATA_CLIPPED = 2;
  localparam int DATA_FULL = 3;
  localparam int DATA_ZERO = 4;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  `include "job_nets.svh"
  `include "xcorr_dut.svh"

  // run state
  string  name;
  string  test;
  int     seed;
  int     checks;
  int     errors;
  longint cycle;
  longint rng;

  function automatic int rand_int(input int low, input int high);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return low + int'((rng >> 1) % longint'(high - low + 1));
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0d: %s", cycle, what);
    end
  endfunction

  // fourth power and lag sums from the specification
  function automatic int sat(input int width, input int value);
    int high;
    high = (1 << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic void fourth_power(input int a, input int b, output int zi, output int zq);
    int ui;
    int uq;
    ui = sat(SQ_W, (a * a - b * b + (1 << (SQ_SHIFT - 1))) >>> SQ_SHIFT);
    uq = sat(SQ_W, (2 * a * b + (1 << (SQ_SHIFT - 1))) >>> SQ_SHIFT);
    zi = sat(Z_W, (ui * ui - uq * uq + (1 << (Z_SHIFT - 1))) >>> Z_SHIFT);
    zq = sat(Z_W, (2 * ui * uq + (1 << (Z_SHIFT - 1))) >>> Z_SHIFT);
  endfunction

  class burst_c;
    int id;
    int seq;
    bit admitted;
    int slot;
    longint t0;
    int n;
    int m;
    int w;
    int len;
    int beats;
    int lanes_last;
    bit short_window;
    int r_i[POLS][];
    int r_q[POLS][];
    int z_i[POLS][];
    int z_q[POLS][];
    longint c0;
    longint c_re[];
    longint c_im[];
    longint first_z;
    longint last_z;
    longint limit;
    int passes;
    int pass_len;
    int expect_status;
    int want_status;
    bit expect_start;
    longint start_at;
    longint free_at;
    bit job_seen;
    int passes_seen;
    longint last_lag;
    bit end_seen;
  endclass

  burst_c bursts      [MAX_BURSTS];
  int     burst_count;
  int     plan_next;
  int     seq_next;
  burst_c seq_map     [  1<<SEQ_W];

  function automatic int symbol_value(input int pattern, input bit imag);
    int base;
    case (pattern)
      DATA_QPSK: begin
        base = (rand_int(0, 1) != 0) ? 128 : -128;
        return sat(SYM_W, base + rand_int(-40, 40));
      end
      DATA_CLIPPED: return (rand_int(0, 1) != 0) ? 511 : -512;
      DATA_FULL: return imag ? 240 : -512;
      DATA_ZERO: return 0;
      default: return rand_int(-512, 511);
    endcase
  endfunction

  function automatic burst_c new_burst(input longint t0, input int n, input int m, input int w,
                                       input int len, input int pattern, input int want);
    burst_c b;
    b = new();
    b.id = burst_count;
    b.t0 = t0;
    b.n = n;
    b.m = m;
    b.w = w;
    b.beats = (w + LANES - 1) / LANES;
    b.lanes_last = w - (b.beats - 1) * LANES;
    b.len = (len > b.beats) ? len : b.beats;
    b.want_status = want;
    b.short_window = (w < N_MIN) || (w <= 2 * m);
    b.passes = (m + 1) / 2;
    b.pass_len = (b.beats > SOLVE_PASS_MIN) ? b.beats : SOLVE_PASS_MIN;
    for (int polar = 0; polar < POLS; polar++) begin
      b.r_i[polar] = new[w];
      b.r_q[polar] = new[w];
      b.z_i[polar] = new[w];
      b.z_q[polar] = new[w];
      for (int k = 0; k < w; k++) begin
        b.r_i[polar][k] = symbol_value(pattern, 1'b0);
        b.r_q[polar][k] = symbol_value(pattern, 1'b1);
        fourth_power(b.r_i[polar][k], b.r_q[polar][k], b.z_i[polar][k], b.z_q[polar][k]);
      end
    end
    b.c_re = new[m + 1];
    b.c_im = new[m + 1];
    for (int lag = 0; lag <= m; lag++) begin
      b.c_re[lag] = 0;
      b.c_im[lag] = 0;
      for (int polar = 0; polar < POLS; polar++) begin
        for (int k = lag; k < w; k++) begin
          longint a;
          longint bq;
          longint c;
          longint d;
          a  = b.z_i[polar][k];
          bq = b.z_q[polar][k];
          c  = b.z_i[polar][k-lag];
          d  = b.z_q[polar][k-lag];
          b.c_re[lag] += a * c + bq * d;
          b.c_im[lag] += bq * c - a * d;
        end
      end
    end
    b.c0 = b.c_re[0];
    b.expect_status = -1;
    b.free_at = -1;
    b.start_at = -1;
    b.last_lag = -1;
    bursts[burst_count] = b;
    burst_count++;
    return b;
  endfunction

  // test plans
  localparam int ANY = -1;

  longint plan_time;
  longint hold_from[$];
  longint hold_to[$];

  function automatic int job_cycles(input int n, input int m);
    int per_pass;
    per_pass = n / LANES;
    if (per_pass < SOLVE_PASS_MIN) per_pass = SOLVE_PASS_MIN;
    return ((m + 1) / 2) * per_pass;
  endfunction

  function automatic void add(input int gap, input int n, input int m, input int w, input int len,
                              input int pattern, input int want);
    burst_c b;
    plan_time += gap;
    b = new_burst(plan_time, n, m, w, len, pattern, want);
  endfunction

  // a gap long enough for any earlier job and its context to finish
  function automatic int idle_gap(input int n, input int m);
    return job_cycles(N_MAX, M_MAX) + 2 * BACK_CYCLES + 40;
  endfunction

  // status of a stored job that starts this many cycles after its burst's first beat
  function automatic int status_at(input int start, input int n, input int m);
    return (start + 2 <= DELAY_BEATS - BACK_CYCLES - job_cycles(n, m)) ? JOB_DONE : JOB_BUSY;
  endfunction

  function automatic int pick_m(input int choice);
    if (choice > M_MAX) return M_MAX;
    return choice;
  endfunction

  function automatic void plan_basic();
    int sizes[3];
    int lags [6];
    sizes = '{256, 512, 1024};
    lags  = '{1, 2, 15, 16, M_MAX - 1, M_MAX};
    for (int size = 0; size < 3; size++) begin
      if (sizes[size] > N_MAX) continue;
      for (int lag = 0; lag < 6; lag++) begin
        int m;
        m = pick_m(lags[lag]);
        if (m < 1) continue;
        add(idle_gap(sizes[size], m), sizes[size], m, sizes[size], sizes[size] / LANES + 3,
            (lag % 2 == 0) ? DATA_RANDOM : DATA_QPSK, JOB_DONE);
      end
    end
  endfunction

  function automatic void plan_partial();
    int windows[10];
    windows = '{N_MAX - 1, N_MAX - LANES + 1, 300, 257, 256, 255, 100, LANES, 1, 2 * LANES + 5};
    for (int index = 0; index < 10; index++) begin
      int w;
      int m;
      w = (windows[index] < N_MAX) ? windows[index] : N_MAX;
      m = pick_m(1 + index * 3 % 16);
      add(idle_gap(N_MAX, m), N_MAX, m, w, 0, DATA_RANDOM,
          ((w < N_MIN) || (w <= 2 * m)) ? JOB_SHORT : JOB_DONE);
    end
    // a window of 2M symbols or fewer is short even above N_MIN
    if (2 * M_MAX >= N_MIN) begin
      add(idle_gap(N_MAX, M_MAX), N_MAX, M_MAX, 2 * M_MAX, 0, DATA_RANDOM, JOB_SHORT);
    end
  endfunction

  function automatic void plan_extreme();
    int patterns[4];
    patterns = '{DATA_FULL, DATA_CLIPPED, DATA_ZERO, DATA_FULL};
    for (int index = 0; index < 4; index++) begin
      add(idle_gap(N_MAX, M_MAX), N_MAX, M_MAX, N_MAX, 0, patterns[index], JOB_DONE);
      add(idle_gap(N_MAX, M_MAX), N_MAX, 1, N_MAX, 0, patterns[index], JOB_DONE);
    end
  endfunction

  function automatic void plan_sched();
    int n;
    int m;
    int cycles;
    n = (N_MAX >= 512) ? 512 : N_MAX;
    m = M_MAX;
    cycles = job_cycles(n, m);

    // back to back at the sustained rate, each starting live
    for (int index = 0; index < 4; index++) begin
      add((index == 0) ? 100 : cycles, n, m, n, cycles, DATA_QPSK, JOB_DONE);
    end

    // a short burst between long ones holds the second slot
    add(idle_gap(n, m), n, m, n, n / LANES, DATA_RANDOM, JOB_DONE);
    add(n / LANES, n, m, 3 * LANES, 0, DATA_RANDOM, JOB_SHORT);
    add(cycles - n / LANES, n, m, n, n / LANES, DATA_RANDOM, JOB_DONE);
    add(cycles, n, m, n, n / LANES, DATA_RANDOM, JOB_DONE);

    // A queued window completes just as the job ahead ends and the next burst
    // arrives. The queued job goes first and the new burst waits.
    begin
      int plen;
      int opened;
      plen   = (n / LANES > SOLVE_PASS_MIN) ? n / LANES : SOLVE_PASS_MIN;
      opened = 3 + ((m + 1) / 2 - 1) * plen + n / LANES;
      add(idle_gap(n, m), n, m, n, n / LANES, DATA_RANDOM, JOB_DONE);
      add(opened - n / LANES, n, m, n, n / LANES, DATA_RANDOM, status_at(4 + n / LANES, n, m));
      add(n / LANES, n, m, n, n / LANES, DATA_RANDOM, ANY);
    end

    // no free context: the job waits for its window and reads every pass from the store
    add(idle_gap(n, m), n, m, n, 0, DATA_RANDOM, status_at(
        (n / LANES + 4 > 30) ? n / LANES + 4 : 30, n, m));
    hold_from.push_back(plan_time - 2);
    hold_to.push_back(plan_time + 30);

    // a burst behind a full-size job cannot meet its deadline from the store
    add(idle_gap(n, m), N_MAX, M_MAX, N_MAX, N_MAX / LANES, DATA_RANDOM, JOB_DONE);
    add(N_MAX / LANES, N_MAX, M_MAX, N_MAX, N_MAX / LANES, DATA_RANDOM, status_at(
        4 + job_cycles(N_MAX, M_MAX) - N_MAX / LANES, N_MAX, M_MAX));

    // both slots busy: the third burst is refused
    add(idle_gap(N_MAX, M_MAX), n, m, n, n / LANES, DATA_RANDOM, JOB_DONE);
    add(n / LANES, n, m, n, n / LANES, DATA_RANDOM, status_at(4 + cycles - n / LANES, n, m));
    add(n / LANES, n, m, n, n / LANES, DATA_RANDOM, ANY);
    add(3, n, m, 2 * LANES, 0, DATA_RANDOM, ANY);
    add(idle_gap(n, m), n, m, n, 0, DATA_RANDOM, JOB_DONE);
  endfunction

  function automatic void plan_latency();
    int n;
    n = (N_MAX >= 512) ? 512 : N_MAX;
    add(100, n, M_MAX, n, n / LANES, DATA_QPSK, JOB_DONE);
    add(idle_gap(n, M_MAX), n, M_MAX, n, n / LANES, DATA_RANDOM, JOB_DONE);
    add(idle_gap(n, M_MAX), N_MAX, M_MAX, N_MAX, N_MAX / LANES, DATA_RANDOM, JOB_DONE);
  endfunction

  function automatic void plan_random(input int count);
    for (int index = 0; index < count; index++) begin
      int n;
      int m;
      int w;
      int gap;
      int pattern;
      n = N_MIN + N_STEP * rand_int(0, (N_MAX - N_MIN) / N_STEP);
      m = rand_int(1, M_MAX);
      if (rand_int(0, 2) == 0) begin
        n = N_MAX;
        m = M_MAX;
      end
      case (rand_int(
          0, 3
      ))
        0: w = rand_int(1, n);
        1: w = n - rand_int(0, LANES);
        default: w = n;
      endcase
      if (w < 1) w = 1;
      case (rand_int(
          0, 3
      ))
        0: gap = rand_int(START_SPACING, 12);
        1: gap = rand_int(12, job_cycles(n, m));
        default: gap = rand_int(job_cycles(n, m), 2 * job_cycles(n, m) + 40);
      endcase
      if (index == 0) gap = 50;
      if (burst_count > 0 && gap < bursts[burst_count-1].len) begin
        gap = bursts[burst_count-1].len;
      end
      pattern = rand_int(0, 9);
      pattern = (pattern < 5) ? DATA_RANDOM : (pattern < 8) ? DATA_QPSK :
          (pattern == 8) ? DATA_CLIPPED : DATA_FULL;
      add(gap, n, m, w, (w == n) ? n / LANES + rand_int(0, 8) : 0, pattern, ANY);
      if (rand_int(0, 9) == 0) begin
        hold_from.push_back(plan_time + rand_int(-10, 10));
        hold_to.push_back(hold_from[$] + rand_int(1, 80));
      end
    end
  endfunction

  // every operand pair of the booth rows, against the plain product
  function automatic void booth_all();
    int wrong;
    wrong = 0;
    for (int x = -(1 << (Z_W - 1)); x < (1 << (Z_W - 1)); x++) begin
      for (int y = -(1 << (Z_W - 1)); y < (1 << (Z_W - 1)); y++) begin
        for (int negate = 0; negate < 2; negate++) begin
          pp_rows_t    rows;
          logic [31:0] total;
          logic [31:0] product;
          rows  = booth_rows(booth_encode(z_t'(y)), z_t'(x), negate[0]);
          total = 32'(pp_const(1));
          for (int row = 0; row < PP_ROWS; row++) begin
            total += 32'(rows[row]);
          end
          product = (negate != 0) ? 32'(-x * y) : 32'(x * y);
          checks++;
          if (total != product) begin
            wrong++;
            if (wrong <= 5) check(1'b0, $sformatf("booth rows of %0d * %0d", x, y));
          end
        end
      end
    end
    check(wrong == 0, $sformatf("%0d wrong booth products", wrong));
  endfunction

  // stimulus: ingress stand-in
  typedef struct {
    longint    at;
    beat_t     data;
    tap_side_t side;
  } tap_item_t;

  tap_item_t taps    [$];
  int        refused;

  function automatic void accept(input burst_c b, input logic [SLOTS-1:0] free_now);
    b.seq = seq_next;
    seq_next = (seq_next + 1) % (1 << SEQ_W);
    b.admitted = free_now != '0;
    if (!b.admitted) begin
      refused++;
      return;
    end
    b.slot = free_now[0] ? 0 : 1;
    seq_map[b.seq] = b;
    b.first_z = b.t0 + 4;
    b.last_z = b.first_z + b.beats - 1;
    b.limit = b.t0 + DELAY_BEATS - BACK_CYCLES - job_cycles(b.n, b.m);
    for (int beat = 0; beat < b.beats; beat++) begin
      tap_item_t item;
      item.at   = b.t0 + 2 + beat;
      item.data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        int k;
        k = beat * LANES + lane;
        if (k < b.w) begin
          item.data.x[lane].i = SYM_W'(b.r_i[0][k]);
          item.data.x[lane].q = SYM_W'(b.r_q[0][k]);
          item.data.y[lane].i = SYM_W'(b.r_i[1][k]);
          item.data.y[lane].q = SYM_W'(b.r_q[1][k]);
        end else begin
          // lanes past the count carry junk that must not reach z
          item.data.x[lane].i = SYM_W'(rand_int(-512, 511));
          item.data.x[lane].q = SYM_W'(rand_int(-512, 511));
          item.data.y[lane].i = SYM_W'(rand_int(-512, 511));
          item.data.y[lane].q = SYM_W'(rand_int(-512, 511));
        end
      end
      item.side.first = beat == 0;
      item.side.last  = beat == b.beats - 1;
      item.side.lanes = (beat == b.beats - 1) ? LANE_CNT_W'(b.lanes_last) : LANE_CNT_W'(LANES);
      if (beat == b.beats - 1 && b.lanes_last == LANES && rand_int(0, 1) == 0) begin
        item.side.lanes = '0;
      end
      item.side.slot = SLOT_W'(b.slot);
      item.side.seq = SEQ_W'(b.seq);
      item.side.cfg.n = N_W'(b.n);
      item.side.cfg.m = M_W'(b.m);
      item.side.cfg.thr = THR_W'(THR_RESET);
      item.side.t_first = TS_W'(b.t0);
      taps.push_back(item);
    end
  endfunction

  // solver stand-in: two contexts, each freed some cycles after its job ends
  int     ctx_used;
  longint ctx_release[$];

  function automatic bit held(input longint at);
    for (int index = 0; index < hold_from.size(); index++) begin
      if (at >= hold_from[index] && at < hold_to[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
    end
    now         <= TS_W'(cycle);
    alloc_valid <= 1'b0;
    alloc_slot  <= '0;
    tap_valid   <= 1'b0;
    tap_data    <= '0;
    tap_side    <= '0;
    for (int index = ctx_release.size() - 1; index >= 0; index--) begin
      if (ctx_release[index] <= cycle) begin
        ctx_release.delete(index);
        ctx_used--;
      end
    end
    ctx_free <= rst_n && (ctx_used < CONTEXTS) && !held(cycle);
    if (rst_n && plan_next < burst_count && bursts[plan_next].t0 == cycle) begin
      accept(bursts[plan_next], slot_free);
      if (bursts[plan_next].admitted) begin
        alloc_valid <= 1'b1;
        alloc_slot  <= SLOT_W'(bursts[plan_next].slot);
      end
      plan_next++;
    end
    if (taps.size() > 0 && taps[0].at == cycle) begin
      tap_valid <= 1'b1;
      tap_data  <= taps[0].data;
      tap_side  <= taps[0].side;
      taps.pop_front();
    end
  end

  // reference schedule, from the admission and busy rules
  burst_c m_wait       [$];
  longint m_busy_until;
  longint m_store_from;
  longint lat_idle;
  longint lat_full;

  function automatic int model_busy_slots(input longint at);
    int busy;
    busy = 0;
    for (int index = 0; index < burst_count; index++) begin
      burst_c b;
      b = bursts[index];
      if (b.admitted && b.t0 < at && !(b.free_at >= 0 && b.free_at < at)) busy++;
    end
    return busy;
  endfunction

  function automatic void model_start(input burst_c b, input longint at, input bit live);
    b.expect_start = 1'b1;
    b.start_at = at;
    if (live) begin
      if (b.short_window) begin
        b.expect_status = JOB_SHORT;
        m_busy_until = b.last_z;
        m_store_from = b.last_z;
        b.free_at = b.last_z;
      end else begin
        b.expect_status = JOB_DONE;
        m_busy_until = at + b.passes * b.pass_len - 1;
        // a stored job reads two cycles ahead of its first operand, from the cycle after the
        // last read of the job before it, or after a live pass that ends that job
        m_store_from = (b.passes == 1) ? m_busy_until + 1 : m_busy_until - 1;
        b.free_at = (b.passes == 1) ? at + b.pass_len - 1
            : at + (b.passes - 1) * b.pass_len + b.beats - 3;
      end
    end else begin
      b.expect_status = JOB_DONE;
      m_busy_until = at + 1 + b.passes * b.pass_len;
      m_store_from = m_busy_until - 1;
      b.free_at = at + (b.passes - 1) * b.pass_len + b.beats - 1;
    end
  endfunction

  function automatic void model_cycle(input longint at, input bit ctx);
    burst_c arriving;
    bit     was_waiting;
    arriving = null;
    for (int index = 0; index < burst_count; index++) begin
      if (bursts[index].admitted && bursts[index].first_z == at) arriving = bursts[index];
    end
    was_waiting = m_wait.size() > 0;

    if (arriving != null) begin
      if (arriving.short_window && arriving.beats == 1) begin
        arriving.expect_status = JOB_SHORT;
        arriving.free_at = at;
      end else if (at > m_busy_until && ctx && !was_waiting && at <= arriving.limit) begin
        model_start(arriving, at, 1'b1);
      end else begin
        m_wait.push_back(arriving);
      end
    end

    if (was_waiting && at > m_wait[0].last_z) begin
      // a stored job's first operand follows its start by two cycles
      if (at + 2 > m_wait[0].limit) begin
        m_wait[0].expect_status = JOB_BUSY;
        m_wait[0].free_at = at;
        void'(m_wait.pop_front());
      end else if (at >= m_store_from && ctx) begin
        model_start(m_wait[0], at, 1'b0);
        void'(m_wait.pop_front());
      end
    end

    for (int index = m_wait.size() - 1; index >= 0; index--) begin
      if (m_wait[index].last_z == at && m_wait[index].short_window) begin
        m_wait[index].expect_status = JOB_SHORT;
        m_wait[index].free_at = at;
        m_wait.delete(index);
      end
    end
  endfunction

  // monitors
  burst_c end_order  [$];
  longint mac_cycles;
  int     ends_seen;
  int     lags_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      // admission as the model predicts it
      if (plan_next > 0 && bursts[plan_next-1].t0 == cycle) begin
        burst_c b;
        b = bursts[plan_next-1];
        check(b.admitted == (model_busy_slots(cycle) < SLOTS), $sformatf(
              "burst %0d admitted %0d, model has %0d busy slots",
              b.id,
              b.admitted,
              model_busy_slots(
                  cycle
              )
              ));
        if (b.admitted) end_order.push_back(b);
      end

      model_cycle(cycle, ctx_free);

      // fourth powers two cycles after the tap
      if (z_valid) begin
        burst_c b;
        int     beat;
        b = seq_map[z_side.seq];
        check(b != null, "z beat of an unknown burst");
        if (b != null) begin
          beat = int'(cycle - b.first_z);
          check(beat >= 0 && beat < b.beats, $sformatf("burst %0d z beat at offset %0d", b.id, beat
                ));
          check(
              z_side.first == (beat == 0) && z_side.last == (beat == b.beats - 1)
                && int'(z_side.slot) == b.slot && z_side.t_first == TS_W'(b.t0)
                && int'(z_side.cfg.m) == b.m && int'(z_side.cfg.n) == b.n,
              $sformatf("burst %0d z side", b.id));
          for (int lane = 0; lane < LANES; lane++) begin
            int k;
            int ex_i;
            int ex_q;
            int ey_i;
            int ey_q;
            k = beat * LANES + lane;
            ex_i = (k < b.w) ? b.z_i[0][k] : 0;
            ex_q = (k < b.w) ? b.z_q[0][k] : 0;
            ey_i = (k < b.w) ? b.z_i[1][k] : 0;
            ey_q = (k < b.w) ? b.z_q[1][k] : 0;
            if (int'(z_data.x[lane].i) != ex_i || int'(z_data.x[lane].q) != ex_q
                || int'(z_data.y[lane].i) != ey_i || int'(z_data.y[lane].q) != ey_q) begin
              check(1'b0, $sformatf("burst %0d beat %0d lane %0d z", b.id, beat, lane));
            end
          end
          checks++;
        end
      end else begin
        for (int index = 0; index < burst_count; index++) begin
          if (bursts[index].admitted && cycle >= bursts[index].first_z
              && cycle <= bursts[index].last_z) begin
            check(1'b0, $sformatf("burst %0d z beat missing", index));
          end
        end
      end

      // window energy
      for (int index = 0; index < burst_count; index++) begin
        burst_c b;
        b = bursts[index];
        if (b.admitted && cycle == b.last_z + C0_LAT) begin
          check(c0 == C0_W'(b.c0), $sformatf("burst %0d C(0) %0d, expected %0d", b.id, c0, b.c0));
        end
      end

      // jobs
      if (job_valid) begin
        burst_c b;
        b = seq_map[job.seq];
        check(b != null && !b.job_seen, "job of an unknown or repeated burst");
        if (b != null) begin
          b.job_seen = 1'b1;
          check(b.expect_start && b.start_at == cycle - 1, $sformatf(
                "burst %0d job start %0d, model %0d", b.id, cycle - 1, b.start_at));
          check(int'(job.m) == b.m, $sformatf("burst %0d job M", b.id));
          ctx_used++;
        end
      end

      if (lag_valid) begin
        burst_c b;
        int     lag_a;
        int     lag_b;
        b = seq_map[lag.seq];
        lags_seen++;
        check(b != null && b.job_seen && !b.end_seen, "lag pair of a burst without a job");
        if (b != null) begin
          lag_a = 2 * int'(lag.pass) - 1;
          lag_b = 2 * int'(lag.pass);
          check(int'(lag.pass) == b.passes_seen + 1 && int'(lag.pass) <= b.passes, $sformatf(
                "burst %0d pass %0d after %0d", b.id, lag.pass, b.passes_seen));
          b.passes_seen++;
          b.last_lag = cycle;
          begin
            longint last_operand;
            last_operand = b.start_at + longint'(lag.pass) * b.pass_len + 1;
            if (b.start_at == b.first_z) last_operand -= 2;
            check(cycle - last_operand <= 5, $sformatf(
                  "burst %0d pass %0d lag pair %0d cycles after its last operand",
                  b.id,
                  lag.pass,
                  cycle - last_operand
                  ));
            if (cycle - last_operand > mac_cycles) mac_cycles = cycle - last_operand;
          end
          if (lag_a <= b.m) begin
            check(longint'($signed(lag.lag_a.i)) == b.c_re[lag_a] && longint'($signed(lag.lag_a.q
                  )) == b.c_im[lag_a], $sformatf(
                  "burst %0d C(%0d) = (%0d, %0d), expected (%0d, %0d)",
                  b.id,
                  lag_a,
                  $signed(
                      lag.lag_a.i
                  ),
                  $signed(
                      lag.lag_a.q
                  ),
                  b.c_re[lag_a],
                  b.c_im[lag_a]
                  ));
          end
          if (lag_b <= b.m) begin
            check(longint'($signed(lag.lag_b.i)) == b.c_re[lag_b] && longint'($signed(lag.lag_b.q
                  )) == b.c_im[lag_b], $sformatf(
                  "burst %0d C(%0d) = (%0d, %0d), expected (%0d, %0d)",
                  b.id,
                  lag_b,
                  $signed(
                      lag.lag_b.i
                  ),
                  $signed(
                      lag.lag_b.q
                  ),
                  b.c_re[lag_b],
                  b.c_im[lag_b]
                  ));
          end else begin
            check(lag.lag_b == '0, $sformatf("burst %0d lag past M not zero", b.id));
          end
          check(lag.c0 == C0_W'(b.c0), $sformatf("burst %0d C(0) in the pair", b.id));
        end
      end

      // ends, once per admitted burst and in burst order
      if (end_valid) begin
        burst_c b;
        ends_seen++;
        check(end_order.size() > 0, "end with no admitted burst outstanding");
        if (end_order.size() > 0) begin
          b = end_order.pop_front();
          b.end_seen = 1'b1;
          check(int'(job_end.seq) == b.seq, $sformatf(
                "end seq %0d, expected burst %0d seq %0d", job_end.seq, b.id, b.seq));
          check(int'(job_end.status) == b.expect_status, $sformatf(
                "burst %0d end %0d, model %0d", b.id, job_end.status, b.expect_status));
          if (b.want_status != ANY) begin
            check(int'(job_end.status) == b.want_status, $sformatf(
                  "burst %0d end %0d, test wants %0d", b.id, job_end.status, b.want_status));
          end
          check(b.job_seen == b.expect_start, $sformatf("burst %0d job pulse", b.id));
          if (job_end.status == JOB_DONE) begin
            check(b.passes_seen == b.passes && b.last_lag <= cycle, $sformatf(
                  "burst %0d ended after %0d of %0d passes", b.id, b.passes_seen, b.passes));
          end else begin
            check(b.passes_seen == 0, $sformatf("burst %0d has lag pairs", b.id));
          end
          if (b.job_seen) begin
            ctx_release.push_back(cycle + ((job_end.status == JOB_DONE) ? BACK_CYCLES : 1));
          end
        end
      end
    end
  end

  // free slots as the model predicts them
  always @(posedge clk) begin
    if (rst_n && cycle > 0) begin
      check(int'($countones(slot_free)) == SLOTS - model_busy_slots(cycle), $sformatf(
            "%0d free slots, model %0d", $countones(slot_free), SLOTS - model_busy_slots(cycle)));
    end
  end

  // run
  initial begin
    int count;
    bit done;
    if (!$value$plusargs("name=%s", name)) name = "xcorr";
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bursts=%d", count)) count = 40;
    rng = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    cycle = 0;
    checks = 0;
    errors = 0;
    burst_count = 0;
    plan_next = 0;
    seq_next = 0;
    plan_time = 20;
    ctx_used = 0;
    refused = 0;
    ends_seen = 0;
    lags_seen = 0;
    mac_cycles = 0;
    m_busy_until = -1;
    m_store_from = -1;
    case (test)
      "basic":   plan_basic();
      "partial": plan_partial();
      "extreme": plan_extreme();
      "sched":   plan_sched();
      "latency": plan_latency();
      "random":  plan_random(count);
      "booth":   booth_all();
      default: begin
        $display("FAIL %s unknown test %s", name, test);
        $fatal(1);
      end
    endcase
    $display("test %s seed %0d: %0d bursts planned, LANES %0d N_MAX %0d M_MAX %0d", test, seed,
             burst_count, LANES, N_MAX, M_MAX);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (cycle > WATCHDOG) begin
        $display("FAIL %s watchdog at cycle %0d", name, cycle);
        $fatal(1);
      end
      done = plan_next == burst_count && end_order.size() == 0
          && (burst_count == 0 || cycle > bursts[burst_count-1].t0 + 400);
    end

    for (int index = 0; index < burst_count; index++) begin
      burst_c b;
      b = bursts[index];
      check(!b.admitted || b.end_seen, $sformatf("burst %0d never ended", index));
      check(b.want_status == ANY || b.admitted, $sformatf("burst %0d refused", index));
    end
    if (test == "sched") begin
      check(refused > 0, "no burst was refused");
    end
    if (test == "latency") begin
      burst_c b;
      b = bursts[0];
      lat_idle = b.last_lag - b.last_z;
      $display("latency: N %0d M %0d, last lag pair %0d cycles after the last z beat", b.n, b.m,
               lat_idle);
      if (LANES == 64 && b.n == 512 && b.m == 16) begin
        check(lat_idle <= 61, "last lag pair later than 61 cycles");
      end
      b = bursts[2];
      lat_full = b.last_lag - b.last_z;
      $display("latency: N %0d M %0d, last lag pair %0d cycles after the last z beat", b.n, b.m,
               lat_full);
      check(b.last_lag - b.t0 + BACK_CYCLES <= DELAY_BEATS,
            "full-size job and back end outlast the delay line");
    end
    begin
      int outcome[3];
      int live;
      int stored;
      outcome = '{0, 0, 0};
      live = 0;
      stored = 0;
      for (int index = 0; index < burst_count; index++) begin
        burst_c b;
        b = bursts[index];
        if (b.admitted && b.expect_status >= 0) outcome[b.expect_status]++;
        if (b.job_seen && b.start_at == b.first_z) live++;
        if (b.job_seen && b.start_at != b.first_z) stored++;
      end
      $display(
          "%0d bursts, %0d refused, %0d done, %0d busy, %0d short, %0d live, %0d from the store",
          burst_count, refused, outcome[JOB_DONE], outcome[JOB_BUSY], outcome[JOB_SHORT], live,
          stored);
      $display(
          "%0d ends, %0d lag pairs, %0d cycles, lag pairs at most %0d cycles after the last operand",
          ends_seen, lags_seen, cycle, mac_cycles);
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
