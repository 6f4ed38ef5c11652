module tb;

  import bcr_pkg::*;

  localparam int MAX_BURSTS = 1024;
  localparam int MAX_BEATS = 32768;
  localparam int MAX_PASSES = 16384;
  localparam int T_BASE = 8;
  localparam int TAP_LAT = 2;
  localparam int LIVE_WINDOW = 8;
  localparam int LATENCY_IDLE = 80;
  localparam int TABLE_LAG = 3;
  localparam int APB_WAIT_MAX = 64;
  localparam int MAX_FAILS = 20;

  localparam int TAG_END = 0;
  localparam int TAG_BURST = 1;
  localparam int TAG_BEAT = 2;
  localparam int TAG_LAG = 3;
  localparam int TAG_TABLE = 4;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  `include "job_nets.svh"
  `include "xcorr_dut.svh"
  `include "solve_dut.svh"

  // run state
  string  name;
  string  build;
  int     tap_lat;
  int     checks;
  int     failures;
  longint cycle;
  bit     running;

  task automatic fail(input string what);
    failures++;
    $display("FAIL %s %s (cycle %0d)", name, what, cycle);
    $error("%s", what);
    if (failures >= MAX_FAILS) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // bursts from the vector file
  int            count;
  int            b_seq        [MAX_BURSTS];
  longint        b_t0         [MAX_BURSTS];
  int            b_src        [MAX_BURSTS];
  int            b_n          [MAX_BURSTS];
  int            b_m          [MAX_BURSTS];
  int            b_thr        [MAX_BURSTS];
  int            b_w          [MAX_BURSTS];
  int            b_beats      [MAX_BURSTS];
  int            b_lanes_last [MAX_BURSTS];
  int            b_admitted   [MAX_BURSTS];
  int            b_estimated  [MAX_BURSTS];
  int            b_short      [MAX_BURSTS];
  int            b_reason     [MAX_BURSTS];
  logic   [63:0] b_est        [MAX_BURSTS];
  int            b_quality    [MAX_BURSTS];
  int            b_reliable   [MAX_BURSTS];
  logic   [63:0] b_step       [MAX_BURSTS];
  int            b_fallback   [MAX_BURSTS];
  int            b_no_stored  [MAX_BURSTS];
  logic   [63:0] b_c0         [MAX_BURSTS];
  int            b_passes     [MAX_BURSTS];
  int            b_open       [MAX_BURSTS];
  int            a_estimated  [MAX_BURSTS];
  int            a_reason     [MAX_BURSTS];
  logic   [63:0] a_est        [MAX_BURSTS];
  int            a_quality    [MAX_BURSTS];
  int            a_reliable   [MAX_BURSTS];
  logic   [63:0] a_step       [MAX_BURSTS];
  int            a_fallback   [MAX_BURSTS];
  int            a_no_stored  [MAX_BURSTS];
  int            b_beat_first [MAX_BURSTS];
  int            b_pass_first [MAX_BURSTS];

  beat_t         beat_mem     [ MAX_BEATS];
  logic   [63:0] lag_a_re     [MAX_PASSES];
  logic   [63:0] lag_a_im     [MAX_PASSES];
  logic   [63:0] lag_b_re     [MAX_PASSES];
  logic   [63:0] lag_b_im     [MAX_PASSES];

  bit            tbl_exp_valid[      SRCS];
  logic   [31:0] tbl_exp_data [      SRCS];

  task automatic bad_vectors(input string what);
    $display("FAIL %s vectors: %s", name, what);
    $fatal(1, "bad vectors");
  endtask

  task automatic load();
    int fd;
    int code;
    int tag;
    int lanes;
    int n_max;
    int m_max;
    int delay;
    int b;
    int beats;
    int passes;
    int entry;
    int valid;
    logic [31:0] value;
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) bad_vectors({"cannot open ", build, "/vectors.txt"});
    code = $fscanf(fd, "%d %d %d %d %d", lanes, n_max, m_max, delay, count);
    if (code != 5 || lanes != LANES || n_max != N_MAX || m_max != M_MAX || delay != DELAY_BEATS
        || count > MAX_BURSTS) begin
      bad_vectors($sformatf(
                  "made for LANES %0d N_MAX %0d M_MAX %0d, build has %0d %0d %0d",
                  lanes,
                  n_max,
                  m_max,
                  LANES,
                  N_MAX,
                  M_MAX
                  ));
    end
    b = -1;
    beats = 0;
    passes = 0;
    forever begin
      code = $fscanf(fd, "%d", tag);
      if (code != 1) bad_vectors("no end tag");
      if (tag == TAG_END) break;
      case (tag)
        TAG_BURST: begin
          b++;
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %h %d %d %h %d %d",
              b_seq[b],
              b_t0[b],
              b_src[b],
              b_n[b],
              b_m[b],
              b_thr[b],
              b_w[b],
              b_beats[b],
              b_lanes_last[b],
              b_admitted[b],
              b_estimated[b],
              b_short[b],
              b_reason[b],
              b_est[b],
              b_quality[b],
              b_reliable[b],
              b_step[b],
              b_fallback[b],
              b_no_stored[b],
              b_c0[b],
              b_passes[b],
              b_open[b]
          );
          if (code != 22) bad_vectors($sformatf("burst %0d unreadable", b));
          if (b_open[b] != 0) begin
            code = $fscanf(
                fd,
                "%d %d %h %d %d %h %d %d",
                a_estimated[b],
                a_reason[b],
                a_est[b],
                a_quality[b],
                a_reliable[b],
                a_step[b],
                a_fallback[b],
                a_no_stored[b]
            );
            if (code != 8) bad_vectors($sformatf("burst %0d alternative unreadable", b));
          end
          b_beat_first[b] = beats;
          b_pass_first[b] = passes;
        end
        TAG_BEAT: begin
          if (b < 0 || beats >= MAX_BEATS) bad_vectors("beat out of place");
          code = $fscanf(fd, "%h", beat_mem[beats]);
          if (code != 1) bad_vectors($sformatf("beat %0d unreadable", beats));
          beats++;
        end
        TAG_LAG: begin
          if (b < 0 || passes >= MAX_PASSES) bad_vectors("lag pair out of place");
          code = $fscanf(
              fd,
              "%h %h %h %h",
              lag_a_re[passes],
              lag_a_im[passes],
              lag_b_re[passes],
              lag_b_im[passes]
          );
          if (code != 4) bad_vectors($sformatf("lag pair %0d unreadable", passes));
          passes++;
        end
        TAG_TABLE: begin
          code = $fscanf(fd, "%d %d %h", entry, valid, value);
          if (code != 3 || entry < 0 || entry >= SRCS) bad_vectors("table entry unreadable");
          tbl_exp_valid[entry] = valid != 0;
          tbl_exp_data[entry]  = value;
        end
        default: bad_vectors($sformatf("unknown tag %0d", tag));
      endcase
    end
    $fclose(fd);
    if (b + 1 != count) bad_vectors($sformatf("%0d bursts, header says %0d", b + 1, count));
    for (int k = 0; k < count; k++) begin
      int next_beat;
      int next_pass;
      next_beat = (k + 1 < count) ? b_beat_first[k+1] : beats;
      next_pass = (k + 1 < count) ? b_pass_first[k+1] : passes;
      if (next_beat - b_beat_first[k] != b_beats[k]) bad_vectors($sformatf("burst %0d beats", k));
      if (next_pass - b_pass_first[k] != b_passes[k]) bad_vectors($sformatf("burst %0d passes", k));
      if (b_passes[k] != ((b_estimated[k] != 0 || (b_open[k] != 0 && a_estimated[k] != 0)) ?
          (b_m[k] + 1) / 2 : 0)) begin
        bad_vectors($sformatf("burst %0d pass count", k));
      end
    end
  endtask

  // an open busy decision: the outcome seen first picks the model's nominal or other result
  int opened;
  int taken_other;

  function automatic void decide(input int b, input bit estimated);
    if (b_open[b] != 1) return;
    b_open[b] = 2;
    opened++;
    if ((b_estimated[b] != 0) == estimated || (a_estimated[b] != 0) != estimated) return;
    taken_other++;
    b_estimated[b] = a_estimated[b];
    b_reason[b] = a_reason[b];
    b_est[b] = a_est[b];
    b_quality[b] = a_quality[b];
    b_reliable[b] = a_reliable[b];
    b_step[b] = a_step[b];
    b_fallback[b] = a_fallback[b];
    b_no_stored[b] = a_no_stored[b];
  endfunction

  function automatic longint start_of(input int b);
    return b_t0[b] + T_BASE;
  endfunction

  // ingress stand-in: admission, window tap and descriptors
  typedef struct {
    longint at;
    int     burst;
    int     beat;
  } tap_item_t;

  tap_item_t taps       [         $];
  tap_item_t descs      [         $];
  int        next_start;
  int        r_admitted [MAX_BURSTS];
  int        r_slot     [MAX_BURSTS];
  int        seq_map    [  1<<SEQ_W];
  int        end_order  [         $];
  int        refused;

  function automatic tap_side_t side_of(input int b, input int beat);
    tap_side_t side;
    side = '0;
    side.first = beat == 0;
    side.last = beat == b_beats[b] - 1;
    side.lanes = (beat == b_beats[b] - 1) ? LANE_CNT_W'(b_lanes_last[b]) : LANE_CNT_W'(LANES);
    side.slot = SLOT_W'(r_slot[b]);
    side.seq = SEQ_W'(b_seq[b]);
    side.cfg.n = N_W'(b_n[b]);
    side.cfg.m = M_W'(b_m[b]);
    side.cfg.thr = THR_W'(b_thr[b]);
    side.t_first = TS_W'(start_of(b));
    return side;
  endfunction

  function automatic void admit(input int b);
    tap_item_t item;
    r_admitted[b] = (slot_free != '0) ? 1 : 0;
    r_slot[b] = slot_free[0] ? 0 : 1;
    seq_map[b_seq[b]] = b;
    if (r_admitted[b] != 0) begin
      end_order.push_back(b);
      for (int beat = 0; beat < b_beats[b]; beat++) begin
        item.at = cycle + tap_lat + beat;
        item.burst = b;
        item.beat = beat;
        taps.push_back(item);
      end
    end else begin
      refused++;
    end
    item.at = cycle + tap_lat + b_beats[b] - 1;
    item.burst = b;
    item.beat = 0;
    descs.push_back(item);
  endfunction

  // table read-back at the end
  bit     readback;
  longint read_started;
  int     read_wait_max;

  always @(negedge clk) begin
    if (rst_n) cycle++;
    now         <= TS_W'(cycle);
    alloc_valid <= 1'b0;
    alloc_slot  <= '0;
    tap_valid   <= 1'b0;
    tap_data    <= '0;
    tap_side    <= '0;
    desc_valid  <= 1'b0;
    desc        <= '0;
    res_pop     <= 1'b0;
    if (rst_n && running) begin
      if (next_start < count && start_of(next_start) == cycle) begin
        admit(next_start);
        if (r_admitted[next_start] != 0) begin
          alloc_valid <= 1'b1;
          alloc_slot  <= SLOT_W'(r_slot[next_start]);
        end
        next_start++;
      end
      if (taps.size() > 0 && taps[0].at == cycle) begin
        tap_valid <= 1'b1;
        tap_data  <= beat_mem[b_beat_first[taps[0].burst]+taps[0].beat];
        tap_side  <= side_of(taps[0].burst, taps[0].beat);
        void'(taps.pop_front());
      end
      if (descs.size() > 0 && descs[0].at == cycle) begin
        int b;
        desc_t d;
        b = descs[0].burst;
        d = '0;
        d.admitted = r_admitted[b] != 0;
        d.cfg.n = N_W'(b_n[b]);
        d.cfg.m = M_W'(b_m[b]);
        d.cfg.thr = THR_W'(b_thr[b]);
        d.n_eff = N_W'(b_w[b]);
        d.src = SRC_W'(b_src[b]);
        d.seq = SEQ_W'(b_seq[b]);
        desc_valid <= 1'b1;
        desc <= d;
        void'(descs.pop_front());
      end
      // the result is taken as the burst's first beat leaves the delay line
      if (res_valid && next_pop < next_push && next_pop < count && cycle >= start_of(
              next_pop
          ) + DELAY_BEATS) begin
        res_pop <= 1'b1;
      end
    end
  end

  // observed progress per burst
  int     r_job            [MAX_BURSTS];
  longint r_job_at         [MAX_BURSTS];
  int     r_passes         [MAX_BURSTS];
  bit     r_ended          [MAX_BURSTS];
  int     next_push;
  int     next_pop;
  int     jobs_open;
  int     overlaps;
  int     live_jobs;
  int     stored_jobs;
  int     short_jobs;
  int     lag_pairs;
  int     from_table;
  int     no_stored;
  int     pop_late;
  int     outcome          [         3];
  int     latency_max;
  int     latency_idle_max;
  longint slack_min;
  longint valid_due        [         $];
  int     valid_src        [         $];

  function automatic string lag_text(input lag_sum_t sum);
    longint re_part;
    longint im_part;
    re_part = longint'($signed(sum.i));
    im_part = longint'($signed(sum.q));
    return $sformatf("(%0d, %0d)", re_part, im_part);
  endfunction

  always @(posedge clk) begin
    if (rst_n && running) begin
      // lag pairs, before jobs so that a context freed in this cycle counts as free
      if (lag_valid) begin
        int b;
        int index;
        int lag_index;
        lag_pairs++;
        b = seq_map[lag.seq];
        check(b >= 0 && b_estimated[b] != 0 && r_job[b] != 0 && !r_ended[b], $sformatf(
              "lag pair for seq %0d, which has no estimated job open", lag.seq));
        if (b >= 0 && b_estimated[b] != 0) begin
          check(int'(lag.pass) == r_passes[b] + 1 && int'(lag.pass) <= b_passes[b], $sformatf(
                "burst %0d pass %0d after %0d of %0d", b, lag.pass, r_passes[b], b_passes[b]));
          r_passes[b]++;
          index = b_pass_first[b] + int'(lag.pass) - 1;
          lag_index = 2 * int'(lag.pass) - 1;
          if (int'(lag.pass) >= 1 && int'(lag.pass) <= b_passes[b]) begin
            check(longint'($signed(lag.lag_a.i)) == longint'(lag_a_re[index]) && longint'($signed(
                  lag.lag_a.q)) == longint'(lag_a_im[index]), $sformatf(
                  "burst %0d C(%0d) %s, expected (%0d, %0d)",
                  b,
                  lag_index,
                  lag_text(
                      lag.lag_a
                  ),
                  longint'(lag_a_re[index]),
                  longint'(lag_a_im[index])
                  ));
            if (lag_index + 1 <= b_m[b]) begin
              check(longint'($signed(lag.lag_b.i)) == longint'(lag_b_re[index]) && longint'($signed(
                    lag.lag_b.q)) == longint'(lag_b_im[index]), $sformatf(
                    "burst %0d C(%0d) %s, expected (%0d, %0d)",
                    b,
                    lag_index + 1,
                    lag_text(
                        lag.lag_b
                    ),
                    longint'(lag_b_re[index]),
                    longint'(lag_b_im[index])
                    ));
            end
          end
          check(64'(lag.c0) == b_c0[b], $sformatf(
                "burst %0d C(0) %0d, expected %0d", b, lag.c0, b_c0[b]));
          if (r_passes[b] == b_passes[b]) jobs_open--;
        end
      end

      // jobs
      if (job_valid) begin
        int b;
        b = seq_map[job.seq];
        if (b >= 0 && b_short[b] == 0) decide(b, 1'b1);
        check(b >= 0 && r_admitted[b] != 0 && r_job[b] == 0 && b_reason[b] != FB_BUSY, $sformatf(
              "job for seq %0d, whose burst is not admitted, already has one or is busy", job.seq));
        if (b >= 0) begin
          r_job[b]++;
          r_job_at[b] = cycle;
          check(int'(job.m) == b_m[b], $sformatf(
                "burst %0d job M %0d, expected %0d", b, job.m, b_m[b]));
          if (jobs_open > 0) overlaps++;
          jobs_open++;
          check(jobs_open <= CONTEXTS, $sformatf(
                "burst %0d job starts with %0d jobs in the solver", b, jobs_open - 1));
          if (b_short[b] != 0) short_jobs++;
          else if (cycle - start_of(b) <= LIVE_WINDOW) live_jobs++;
          else stored_jobs++;
        end
      end

      // ends, one per admitted burst, in burst order
      if (end_valid) begin
        int b;
        int want;
        check(end_order.size() > 0, $sformatf(
              "end of seq %0d with no burst outstanding", job_end.seq));
        if (end_order.size() > 0) begin
          b = end_order.pop_front();
          r_ended[b] = 1'b1;
          decide(b, job_end.status == JOB_DONE);
          want = (b_estimated[b] != 0) ? JOB_DONE : (b_short[b] != 0) ? JOB_SHORT : JOB_BUSY;
          check(int'(job_end.seq) == b_seq[b], $sformatf(
                "end of seq %0d, expected burst %0d seq %0d", job_end.seq, b, b_seq[b]));
          check(int'(job_end.status) == want, $sformatf(
                "burst %0d ends with status %0d, expected %0d", b, job_end.status, want));
          if (want == JOB_DONE) begin
            check(r_job[b] == 1 && r_passes[b] == b_passes[b], $sformatf(
                  "burst %0d ends with %0d jobs and %0d of %0d passes",
                  b,
                  r_job[b],
                  r_passes[b],
                  b_passes[b]
                  ));
          end else if (r_job[b] != 0) begin
            jobs_open--;
          end
          if (want < 3) outcome[want]++;
        end
      end

      // results in burst order, by the deadline
      if (res_push) begin
        int b;
        b = next_push;
        check(b < count, "push after the last burst");
        if (b < count) begin
          check(int'(res_push_seq) == b_seq[b], $sformatf(
                "push of seq %0d, expected burst %0d seq %0d", res_push_seq, b, b_seq[b]));
          check(cycle <= start_of(b) + DELAY_BEATS, $sformatf(
                "burst %0d result pushed %0d cycles after its first beat, limit %0d",
                b,
                cycle - start_of(
                    b
                ),
                DELAY_BEATS
                ));
          if (start_of(b) + DELAY_BEATS - cycle < slack_min) begin
            slack_min = start_of(b) + DELAY_BEATS - cycle;
          end
          if (b_estimated[b] != 0) begin
            longint after_window;
            after_window = cycle - (start_of(b) + b_beats[b] - 1);
            if (after_window > latency_max) latency_max = int'(after_window);
            if (LANES == 64 && b_n[b] == 512 && b_m[b] == 16 && r_job_at[b] - start_of(
                    b
                ) <= LIVE_WINDOW) begin
              if (after_window > latency_idle_max) latency_idle_max = int'(after_window);
              check(after_window <= LATENCY_IDLE, $sformatf(
                    "burst %0d result %0d cycles after its window, limit %0d",
                    b,
                    after_window,
                    LATENCY_IDLE
                    ));
            end
          end
          check(ev_estimated == (b_estimated[b] != 0), $sformatf(
                "burst %0d estimated event %0d", b, ev_estimated));
          check(
              ev_fb_quality == (b_fallback[b] != 0 && b_reason[b] == FB_QUALITY)
                && ev_fb_short == (b_fallback[b] != 0 && b_reason[b] == FB_SHORT)
                && ev_fb_busy == (b_fallback[b] != 0 && b_reason[b] == FB_BUSY),
              $sformatf(
              "burst %0d fallback events %b%b%b, reason %0d",
              b,
              ev_fb_quality,
              ev_fb_short,
              ev_fb_busy,
              b_reason[b]
              ));
          check(ev_no_stored == (b_no_stored[b] != 0), $sformatf(
                "burst %0d no-stored event %0d", b, ev_no_stored));
          if (b_reliable[b] != 0 && b_estimated[b] != 0) begin
            valid_due.push_back(cycle + TABLE_LAG);
            valid_src.push_back(b_src[b]);
          end
        end
        next_push++;
      end else begin
        check(!(ev_estimated || ev_fb_quality || ev_fb_short || ev_fb_busy || ev_no_stored),
              "event without a push");
      end

      // table entries written by reliable estimates
      while (valid_due.size() > 0 && valid_due[0] <= cycle) begin
        check(tbl_valid[valid_src[0]], $sformatf(
              "table entry %0d not valid %0d cycles after its write", valid_src[0], TABLE_LAG));
        void'(valid_due.pop_front());
        void'(valid_src.pop_front());
      end

      // the result as the NCO takes it
      if (res_pop) begin
        int b;
        b = next_pop;
        check(res_valid, "pop of an empty queue");
        check(int'(res.seq) == b_seq[b], $sformatf(
              "head is seq %0d, expected burst %0d seq %0d", res.seq, b, b_seq[b]));
        check(res.res.est == b_est[b][31:0], $sformatf(
              "burst %0d est %h, expected %h", b, res.res.est, b_est[b][31:0]));
        check(int'(res.res.quality) == b_quality[b], $sformatf(
              "burst %0d quality %0d, expected %0d", b, res.res.quality, b_quality[b]));
        check(res.res.step == b_step[b][31:0], $sformatf(
              "burst %0d step %h, expected %h", b, res.res.step, b_step[b][31:0]));
        check(
            res.res.fallback == (b_fallback[b] != 0) && int'(res.res.reason) == b_reason[b]
              && res.res.no_stored == (b_no_stored[b] != 0),
            $sformatf(
            "burst %0d fallback %0d reason %0d no_stored %0d, expected %0d %0d %0d",
            b,
            res.res.fallback,
            res.res.reason,
            res.res.no_stored,
            b_fallback[b],
            b_reason[b],
            b_no_stored[b]
            ));
        if (cycle - (start_of(b) + DELAY_BEATS) > pop_late) begin
          pop_late = int'(cycle - (start_of(b) + DELAY_BEATS));
        end
        if (b_fallback[b] != 0) begin
          if (b_no_stored[b] != 0) no_stored++;
          else from_table++;
        end
        next_pop++;
      end

      if (tbl_ack && readback) begin
        check(tbl_req && !tbl.we, "acknowledge without a read");
        check(tbl_rdata == (tbl_exp_valid[tbl.idx] ? tbl_exp_data[tbl.idx] : 32'd0), $sformatf(
              "table entry %0d reads %h, expected %h (valid %0d)",
              tbl.idx,
              tbl_rdata,
              tbl_exp_data[tbl.idx],
              tbl_exp_valid[tbl.idx]
              ));
      end
    end
  end

  task automatic read_table();
    readback = 1'b1;
    for (int entry = 0; entry < SRCS; entry++) begin
      @(negedge clk);
      tbl_req <= 1'b1;
      tbl.we <= 1'b0;
      tbl.idx <= SRC_W'(entry);
      tbl.wdata <= '0;
      read_started = cycle;
      // the request stays up through the cycle of the acknowledge
      do begin
        @(negedge clk);
      end while (!tbl_ack && cycle - read_started <= APB_WAIT_MAX);
      check(tbl_ack, $sformatf("no acknowledge for table entry %0d", entry));
      if (cycle - read_started > read_wait_max) read_wait_max = int'(cycle - read_started);
      @(negedge clk);
      tbl_req <= 1'b0;
    end
    @(negedge clk);
    readback = 1'b0;
  endtask

  initial begin
    longint limit;
    if (!$value$plusargs("name=%s", name)) name = "estimator";
    if (!$value$plusargs("build=%s", build)) build = ".";

    // +tap_lat=1 taps the first beat a cycle after admission, as the ingress does, which brings a
    // slot's reuse as close to its release as the full chip can
    if (!$value$plusargs("tap_lat=%d", tap_lat)) tap_lat = TAP_LAT;
    cycle = 0;
    checks = 0;
    failures = 0;
    running = 1'b0;
    readback = 1'b0;
    next_start = 0;
    next_push = 0;
    next_pop = 0;
    jobs_open = 0;
    overlaps = 0;
    live_jobs = 0;
    stored_jobs = 0;
    short_jobs = 0;
    lag_pairs = 0;
    from_table = 0;
    opened = 0;
    pop_late = 0;
    taken_other = 0;
    no_stored = 0;
    refused = 0;
    latency_max = 0;
    latency_idle_max = 0;
    slack_min = DELAY_BEATS;
    read_wait_max = 0;
    outcome = '{0, 0, 0};
    taps.delete();
    descs.delete();
    end_order.delete();
    valid_due.delete();
    valid_src.delete();
    for (int k = 0; k < (1 << SEQ_W); k++) seq_map[k] = -1;
    for (int k = 0; k < SRCS; k++) begin
      tbl_exp_valid[k] = 1'b0;
      tbl_exp_data[k]  = '0;
    end
    for (int k = 0; k < MAX_BURSTS; k++) begin
      r_admitted[k] = 0;
      r_slot[k] = 0;
      r_job[k] = 0;
      r_job_at[k] = 0;
      r_passes[k] = 0;
      r_ended[k] = 1'b0;
    end
    now = '0;
    alloc_valid = 1'b0;
    alloc_slot = '0;
    tap_valid = 1'b0;
    tap_data = '0;
    tap_side = '0;
    desc_valid = 1'b0;
    desc = '0;
    res_pop = 1'b0;
    tbl_req = 1'b0;
    tbl = '0;
    tbl_clear = 1'b0;
    load();
    $display("%s: %0d bursts, LANES %0d N_MAX %0d M_MAX %0d", name, count, LANES, N_MAX, M_MAX);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    running = 1'b1;

    limit   = ((count > 0) ? start_of(count - 1) : 0) + 2 * DELAY_BEATS + 1000;
    while (next_pop < count) begin
      @(posedge clk);
      if (cycle > limit) begin
        $display("FAIL %s watchdog at cycle %0d, %0d of %0d results taken", name, cycle, next_pop,
                 count);
        $fatal(1, "watchdog");
      end
    end
    repeat (TABLE_LAG + 2) @(posedge clk);

    // the source of an open burst is its own, so its entry follows the outcome taken
    for (int b = 0; b < count; b++) begin
      if (b_open[b] != 0) begin
        check(b_open[b] == 2, $sformatf("open burst %0d was never decided", b));
        tbl_exp_valid[b_src[b]] = b_estimated[b] != 0 && b_reliable[b] != 0;
        tbl_exp_data[b_src[b]]  = tbl_exp_valid[b_src[b]] ? b_est[b][31:0] : 32'd0;
      end
    end

    for (int k = 0; k < SRCS; k++) begin
      if (tbl_valid[k] != tbl_exp_valid[k]) begin
        check(1'b0, $sformatf(
              "table valid bit %0d is %0d, expected %0d", k, tbl_valid[k], tbl_exp_valid[k]));
      end
    end
    checks++;
    read_table();

    for (int b = 0; b < count; b++) begin
      check(r_admitted[b] == b_admitted[b], $sformatf(
            "burst %0d admitted %0d, expected %0d", b, r_admitted[b], b_admitted[b]));
      check(r_admitted[b] == 0 || r_ended[b], $sformatf("burst %0d never ended", b));
      check(b_estimated[b] == 0 || r_job[b] == 1, $sformatf("burst %0d had %0d jobs", b, r_job[b]));
    end
    check(taps.size() == 0 && descs.size() == 0 && end_order.size() == 0 && valid_due.size() == 0,
          "traffic left over at the end");
    if ($test$plusargs("want_overlap")) begin
      check(overlaps > 0, "no job started while another was still in the solver");
    end

    $display("%s: outcomes done %0d, busy %0d, short %0d, refused %0d", name, outcome[JOB_DONE],
             outcome[JOB_BUSY], outcome[JOB_SHORT], refused);
    $display("%s: %0d open busy decisions, %0d of them the other way", name, opened, taken_other);
    $display("%s: fallbacks to a stored estimate %0d, to zero %0d", name, from_table, no_stored);
    $display(
        "%s: jobs live %0d, from the store %0d, short %0d, %0d lag pairs, %0d started beside another",
        name, live_jobs, stored_jobs, short_jobs, lag_pairs, overlaps);
    $display(
        "%s: results up to %0d cycles after the window, %0d when idle at N 512 M 16, least slack %0d",
        name, latency_max, latency_idle_max, slack_min);
    $display("%s: results popped up to %0d cycles after the first beat left the delay line", name,
             pop_late);
    $display("%s: table read-back waited up to %0d cycles", name, read_wait_max);
    if (failures == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, failures, checks);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
