module tb;
  import bcr_pkg::*;

  localparam int LAT_MAX = 5;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int TABLE_SIZE = 1 << LUT_IDX_W;
  localparam real PI = 3.14159265358979323846;

  typedef struct {
    beat_t      data;
    pipe_side_t side;
    int         cycle;
  } expect_t;

  typedef struct {
    int          beats;
    int          last_lanes;
    logic [31:0] step;
    int          gap;
    bit          no_result;
    bit          bad_seq;
    bit          early;
    res_entry_t  entry;
  } burst_t;

  logic       clk;
  logic       rst_n;
  logic       in_valid;
  beat_t      in_data;
  side_t      in_side;
  logic       res_valid;
  res_entry_t res;
  logic       res_pop;
  logic       out_valid;
  beat_t      out_data;
  pipe_side_t out_side;
  logic       ev_seq_err;

  bcr_nco u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (in_valid),
      .i_data      (in_data),
      .i_side      (in_side),
      .i_res_valid (res_valid),
      .i_res       (res),
      .o_res_pop   (res_pop),
      .o_valid     (out_valid),
      .o_data      (out_data),
      .o_side      (out_side),
      .o_ev_seq_err(ev_seq_err)
  );

  // test state
  string                   name;
  string                   mode;
  int unsigned             seed;
  int                      bursts;
  int                      checks;
  int                      errors;
  int                      cycle;
  int                      latency;
  int                      seq_err_expected;
  int                      seq_err_seen;
  int                      pops;
  int                      first_beats;
  int                      no_results;
  int                      cos_table        [TABLE_SIZE];
  int                      sin_table        [TABLE_SIZE];
  res_entry_t              res_queue        [         $];
  burst_t                  plan             [         $];
  expect_t                 expect_queue     [         $];
  int                      err_cycles       [         $];
  logic        [SEQ_W-1:0] seq;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // reference model from the derotation rules
  function automatic int saturate(input longint value);
    if (value > SYM_MAX) return SYM_MAX;
    if (value < SYM_MIN) return SYM_MIN;
    return int'(value);
  endfunction

  function automatic cplx_t derotate(input cplx_t sym, input logic [31:0] theta);
    logic   [31:0] rounded;
    int            index;
    longint        re;
    longint        im;
    cplx_t         result;
    rounded = theta + 32'(1 << 21);
    index = int'(rounded[31:22]);
    re = longint'(sym.i) * cos_table[index] + longint'(sym.q) * sin_table[index] + 1024;
    im = longint'(sym.q) * cos_table[index] - longint'(sym.i) * sin_table[index] + 1024;
    result.i = sym_t'(saturate(re >>> 11));
    result.q = sym_t'(saturate(im >>> 11));
    return result;
  endfunction

  function automatic beat_t model_beat(input beat_t data, input logic [31:0] step, input int beat,
                                       input int lanes);
    beat_t        result;
    logic  [31:0] theta;
    for (int lane = 0; lane < LANES; lane++) begin
      theta = 32'((longint'(beat) * LANES + lane) * longint'(step));
      if (lane < lanes) begin
        result.x[lane] = derotate(data.x[lane], theta);
        result.y[lane] = derotate(data.y[lane], theta);
      end else begin
        result.x[lane] = '0;
        result.y[lane] = '0;
      end
    end
    return result;
  endfunction

  // stimulus
  function automatic sym_t random_component();
    int pick;
    pick = $urandom_range(0, 15);
    if (pick == 0) return sym_t'(SYM_MIN);
    if (pick == 1) return sym_t'(SYM_MAX);
    return sym_t'($urandom);
  endfunction

  function automatic beat_t random_beat();
    beat_t data;
    for (int lane = 0; lane < LANES; lane++) begin
      data.x[lane].i = random_component();
      data.x[lane].q = random_component();
      data.y[lane].i = random_component();
      data.y[lane].q = random_component();
    end
    return data;
  endfunction

  function automatic logic [31:0] random_step();
    unique case ($urandom_range(
        0, 9
    ))
      0: return 32'h0000_0000;
      1: return 32'h7fff_ffff;
      2: return 32'h8000_0001;
      3: return 32'h8000_0000;
      4: return 32'($urandom_range(0, 4000)) - 32'd2000;
      default: return 32'($urandom);
    endcase
  endfunction

  function automatic burst_t random_burst();
    burst_t burst;
    burst.step      = random_step();
    burst.no_result = 1'b0;
    burst.bad_seq   = 1'b0;
    unique case (mode)
      "short": begin
        burst.beats = 1;
        burst.gap   = 2;
      end
      "extreme": begin
        burst.beats = $urandom_range(1, 40);
        burst.gap   = $urandom_range(0, 3);
      end
      "seqerr": begin
        burst.beats     = $urandom_range(1, 6);
        burst.gap       = $urandom_range(0, 4);
        burst.no_result = ($urandom_range(0, 5) == 0);
        burst.bad_seq   = !burst.no_result && ($urandom_range(0, 4) == 0);
      end
      default: begin
        burst.beats = $urandom_range(1, 12);
        burst.gap   = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 20) : $urandom_range(0, 2);
        burst.step  = ($urandom_range(0, 2) == 0) ? random_step() : 32'($urandom);
      end
    endcase
    // starts at least three cycles apart
    if (burst.beats + burst.gap < START_SPACING) begin
      burst.gap = START_SPACING - burst.beats;
    end
    burst.last_lanes = $urandom_range(1, LANES);
    if ($urandom_range(0, 3) == 0) begin
      burst.last_lanes = LANES;
    end
    return burst;
  endfunction

  function automatic result_t random_result(input logic [31:0] step);
    result_t result;
    result.est       = $urandom;
    result.step      = step;
    result.quality   = QUAL_W'($urandom);
    result.fallback  = 1'($urandom);
    result.reason    = fb_reason_e'($urandom_range(0, 3));
    result.no_stored = 1'($urandom);
    return result;
  endfunction

  // every burst with its result entry, ahead of time
  task automatic plan_bursts();
    logic [SEQ_W-1:0] burst_seq;
    burst_seq = seq;
    for (int index = 0; index < bursts; index++) begin
      burst_t burst;
      burst           = random_burst();
      burst.entry.res = random_result(burst.step);
      burst.entry.seq = burst.bad_seq ? burst_seq + SEQ_W'($urandom_range(1, 7)) : burst_seq;
      burst.early     = index > 0 && mode != "seqerr" && ($urandom_range(0, 1) == 0);
      plan.push_back(burst);
      burst_seq = burst_seq + 1'b1;
    end
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    in_valid = 1'b0;
    in_data  = random_beat();
    in_side  = side_t'({$urandom, $urandom});
    show_queue();
  endtask

  task automatic drive_burst(input burst_t burst, input burst_t next_burst, input bit has_next);
    result_t applied;
    expect_t expected;
    int      lanes;
    applied = burst.no_result ? '0 : burst.entry.res;
    if (burst.no_result || burst.bad_seq) begin
      seq_err_expected++;
    end
    if (burst.no_result) begin
      no_results++;
    end
    for (int beat = 0; beat < burst.beats; beat++) begin
      @(negedge clk);
      // a result may wait in the queue from the previous burst's first beat
      if (beat == 0 && !burst.no_result && !burst.early) begin
        res_queue.push_back(burst.entry);
      end
      if (beat == 0 && has_next && next_burst.early) begin
        res_queue.push_back(next_burst.entry);
      end
      if (beat == 0) begin
        first_beats++;
        if (burst.no_result || burst.bad_seq) begin
          err_cycles.push_back(cycle);
        end
      end
      in_valid      = 1'b1;
      in_data       = random_beat();
      in_side.first = (beat == 0);
      in_side.last  = (beat == burst.beats - 1);
      in_side.seq   = seq;
      in_side.src   = SRC_W'($urandom);
      in_side.trunc = 1'($urandom);
      lanes         = LANES;
      in_side.lanes = LANE_CNT_W'(LANES);
      if (in_side.last) begin
        lanes = burst.last_lanes;
        in_side.lanes = LANE_CNT_W'(lanes);
        // lanes of 0 or over LANES mean a full beat
        if (lanes == LANES && $urandom_range(0, 1) == 0) begin
          in_side.lanes = (($urandom_range(0, 1) == 0) || (LANES + 1 >= (1 << LANE_CNT_W))) ? '0 :
              LANE_CNT_W'($urandom_range(LANES + 1, (1 << LANE_CNT_W) - 1));
        end
      end else if ($urandom_range(0, 1) == 0) begin
        in_side.lanes = LANE_CNT_W'($urandom);
      end
      show_queue();
      expected.data           = model_beat(in_data, applied.step, beat, lanes);
      expected.side.side      = in_side;
      expected.side.rec.res   = in_side.last ? applied : '0;
      expected.side.rec.slips = '0;
      expected.cycle          = cycle;
      expect_queue.push_back(expected);
    end
    seq = seq + 1'b1;
    for (int idle = 0; idle < burst.gap; idle++) begin
      idle_cycle();
    end
  endtask

  // result queue as seen by the design
  task automatic show_queue();
    res_valid = (res_queue.size() > 0);
    res       = res_valid ? res_queue[0] : res_entry_t'($urandom);
  endtask

  // output checks
  always @(posedge clk) begin
    if (rst_n) begin
      if (res_pop) begin
        pops++;
        if (!(in_valid && in_side.first) || res_queue.size() == 0) begin
          $error("FAIL %s pop without a first beat at cycle %0d", name, cycle);
          errors++;
        end else begin
          void'(res_queue.pop_front());
        end
      end
      if (ev_seq_err) begin
        seq_err_seen++;
        if (err_cycles.size() == 0 || cycle - err_cycles[0] > 2) begin
          $error("FAIL %s unexpected seq error event at cycle %0d", name, cycle);
          errors++;
        end else begin
          void'(err_cycles.pop_front());
        end
      end
      if (out_valid) begin
        check_output();
      end
    end
  end

  task automatic check_output();
    expect_t expected;
    if (expect_queue.size() == 0) begin
      $error("FAIL %s output beat with nothing expected at cycle %0d", name, cycle);
      errors++;
      return;
    end
    expected = expect_queue.pop_front();
    if (latency < 0) begin
      latency = cycle - expected.cycle;
    end
    if (cycle - expected.cycle != latency || latency > LAT_MAX) begin
      $error("FAIL %s latency %0d, first beat had %0d", name, cycle - expected.cycle, latency);
      errors++;
    end
    checks++;
    if (out_side != expected.side) begin
      $error("FAIL %s sideband at cycle %0d: got %h expected %h", name, cycle, out_side,
             expected.side);
      errors++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      checks += 2;
      if (out_data.x[lane] != expected.data.x[lane] || out_data.y[lane] != expected.data.y[lane])
      begin
        $error("FAIL %s lane %0d at cycle %0d: got x %h y %h expected x %h y %h", name, lane, cycle,
               out_data.x[lane], out_data.y[lane], expected.data.x[lane], expected.data.y[lane]);
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("FAIL %s watchdog at cycle %0d", name, cycle);
      $fatal(1);
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "nco";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 100;
    void'($urandom(seed));
    if (mode != "random" && mode != "extreme" && mode != "short" && mode != "seqerr") begin
      $display("FAIL %s unknown mode %s", name, mode);
      $fatal(1, "bad plusarg");
    end
    for (int index = 0; index < TABLE_SIZE; index++) begin
      cos_table[index] = int'(real'(LUT_AMP) * $cos(2.0 * PI * index / TABLE_SIZE));
      sin_table[index] = int'(real'(LUT_AMP) * $sin(2.0 * PI * index / TABLE_SIZE));
    end
    cycle            = 0;
    checks           = 0;
    errors           = 0;
    latency          = -1;
    seq_err_expected = 0;
    seq_err_seen     = 0;
    pops             = 0;
    first_beats      = 0;
    no_results       = 0;
    seq              = SEQ_W'($urandom);
    rst_n            = 1'b0;
    in_valid         = 1'b0;
    in_data          = '0;
    in_side          = '0;
    show_queue();
    if (mode == "seqerr") begin
      // error injection trips the queue contract checks on purpose
      $assertoff(0, tb.u_dut.a_pop_at_first);
      $assertoff(0, tb.u_dut.a_seq_match);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    plan_bursts();
    for (int index = 0; index < bursts; index++) begin
      drive_burst(plan[index], plan[(index+1)%bursts], index + 1 < bursts);
    end
    repeat (LAT_MAX + 4) idle_cycle();
    finish_test();
  end

  task automatic finish_test();
    if (expect_queue.size() != 0) begin
      $error("FAIL %s %0d beats never left", name, expect_queue.size());
      errors++;
    end
    if (seq_err_seen != seq_err_expected || err_cycles.size() != 0) begin
      $error("FAIL %s seq error events %0d, expected %0d", name, seq_err_seen, seq_err_expected);
      errors++;
    end
    if (pops != first_beats - no_results) begin
      $error("FAIL %s %0d pops for %0d first beats", name, pops, first_beats);
      errors++;
    end
    if (res_queue.size() != 0) begin
      $error("FAIL %s %0d results left in the queue", name, res_queue.size());
      errors++;
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1);
    end
    $finish;
  endtask

endmodule
