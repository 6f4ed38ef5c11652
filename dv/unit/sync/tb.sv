module tb;
  import bcr_pkg::*;

  localparam int WORD_BEATS = SYNC_SPAN / LANES;
  localparam int PASS_LAT = 1;
  localparam int RESET_CYCLES = 4;
  localparam int AMP = 128;
  localparam int MAX_BEATS = (S_MAX + 1) * WORD_BEATS + 4;

  // content of one polarization of a burst
  typedef enum int {
    KIND_WORD,
    KIND_NOISY,
    KIND_RANDOM,
    KIND_ZERO,
    KIND_TIE,
    KIND_BOUNDARY,
    KIND_FULL,
    KINDS
  } kind_e;

  typedef struct {
    logic [SEQ_W-1:0]       seq;
    int                     offset;
    logic [SYNC_THR_W-1:0]  thr;
    logic [SYNC_WORD_W-1:0] word;
    int                     length;
    int                     last_lanes;
    kind_e                  kind[2];
    int                     rot[2];
    int                     flips[2];
  } plan_t;

  typedef struct {
    logic [SEQ_W-1:0] seq;
    logic             found[2];
    logic [1:0]       rot[2];
    int               trigger;
  } decision_t;

  // settings
  string                         name;
  int unsigned                   seed;
  int                            burst_total;
  int                            offset_arg;
  int                            kind_arg;
  string                         kind_name;
  string                         length_name;
  int                            length_mode;
  int                            gap_max;
  int                            sigma;
  int                            reset_at;

  // dut ports
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic        [SYNC_WORD_W-1:0] sync_word;
  logic        [        S_W-1:0] sync_off;
  logic        [ SYNC_THR_W-1:0] sync_thr;
  logic                          in_valid;
  beat_t                         in_data;
  pipe_side_t                    in_side;
  logic                          out_valid;
  beat_t                         out_data;
  pipe_side_t                    out_side;
  logic                          dec_valid;
  sync_dec_t                     dec;
  logic        [            1:0] ev_absent;

  always #5 clk = ~clk;

  bcr_sync u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sync_word     (sync_word),
      .i_sync_off      (sync_off),
      .i_sync_thr      (sync_thr),
      .i_valid         (in_valid),
      .i_data          (in_data),
      .i_side          (in_side),
      .o_valid         (out_valid),
      .o_data          (out_data),
      .o_side          (out_side),
      .o_dec_valid     (dec_valid),
      .o_dec           (dec),
      .o_ev_sync_absent(ev_absent)
  );

  // state
  int                     checks;
  int                     intent_checks;
  int                     errors;
  int                     now;
  logic                   prev_valid;
  beat_t                  prev_data;
  pipe_side_t             prev_side;
  logic                   prev_reset;
  decision_t              expected       [        $];
  int                     found_count    [        2];
  int                     rot_count      [        4];
  int                     decisions_seen;
  int                     latency_max;

  // stimulus
  plan_t                  plan;
  beat_t                  beats          [MAX_BEATS];
  logic                   in_burst;
  int                     beat_index;
  int                     gap_left;
  int                     started;
  logic       [SEQ_W-1:0] next_seq;
  int                     reset_left;
  logic                   done;

  // model of the burst on the input
  plan_t                  plan_of_input;
  plan_t                  model_plan;
  int                     model_index;
  logic                   model_open;
  logic                   model_decided;
  sym_t                   word_i         [        2] [SYNC_SPAN];
  sym_t                   word_q         [        2] [SYNC_SPAN];

  `include "unit_checks.svh"

  function automatic sym_t clip(input int value);
    if (value > SYM_MAX) return sym_t'(SYM_MAX);
    if (value < SYM_MIN) return sym_t'(SYM_MIN);
    return sym_t'(value);
  endfunction

  function automatic string kind_label(input kind_e kind);
    case (kind)
      KIND_WORD: return "word";
      KIND_NOISY: return "noisy";
      KIND_RANDOM: return "random";
      KIND_ZERO: return "zero";
      KIND_TIE: return "tie";
      KIND_BOUNDARY: return "boundary";
      KIND_FULL: return "full";
      default: return "none";
    endcase
  endfunction

  function automatic int noise();
    int sum;
    sum = 0;
    for (int term = 0; term < 4; term++) sum += pick(-sigma, sigma);
    return sum;
  endfunction

  // a word bit of 0 is +1 and of 1 is -1
  function automatic int word_sign(input logic [SYNC_WORD_W-1:0] word, input int bit_index);
    return word[bit_index] ? -1 : 1;
  endfunction

  // (a + jb) j^rot
  function automatic void turn(inout int re, inout int im, input int rot);
    int keep;
    for (int step = 0; step < rot; step++) begin
      keep = re;
      re   = -im;
      im   = keep;
    end
  endfunction

  // symbol j of the word region for one polarization
  function automatic cplx_t word_symbol(input plan_t burst, input int pol, input int j);
    int re;
    int im;
    int wi;
    int wq;
    cplx_t sym;
    wi = word_sign(burst.word, 2 * j);
    wq = word_sign(burst.word, 2 * j + 1);
    case (burst.kind[pol])
      KIND_WORD, KIND_NOISY: begin
        re = AMP * wi;
        im = AMP * wq;
        turn(re, im, burst.rot[pol]);
        if (burst.kind[pol] == KIND_NOISY) begin
          re += noise();
          im += noise();
        end
      end
      KIND_FULL: begin
        re = (wi > 0) ? SYM_MAX : SYM_MIN;
        im = (wq > 0) ? SYM_MAX : SYM_MIN;
        turn(re, im, burst.rot[pol]);
      end
      KIND_BOUNDARY: begin
        re = AMP * wi;
        im = AMP * wq;
        if (j < burst.flips[pol]) begin
          re = -re;
          im = -im;
        end
        turn(re, im, burst.rot[pol]);
      end
      KIND_TIE: begin
        // (1 - j) j^rot times the word symbol puts R on a diagonal
        int c_re;
        int c_im;
        c_re = AMP / 2;
        c_im = -AMP / 2;
        turn(c_re, c_im, burst.rot[pol]);
        re = c_re * wi - c_im * wq;
        im = c_re * wq + c_im * wi;
      end
      KIND_ZERO: begin
        re = 0;
        im = 0;
      end
      default: begin
        re = AMP * ((pick(0, 1) != 0) ? 1 : -1) + noise();
        im = AMP * ((pick(0, 1) != 0) ? 1 : -1) + noise();
      end
    endcase
    sym.i = clip(re);
    sym.q = clip(im);
    return sym;
  endfunction

  function automatic cplx_t filler_symbol(input plan_t burst, input int pol);
    cplx_t sym;
    if (burst.kind[pol] == KIND_ZERO) return '0;
    sym.i = clip(AMP * ((pick(0, 1) != 0) ? 1 : -1) + noise());
    sym.q = clip(AMP * ((pick(0, 1) != 0) ? 1 : -1) + noise());
    return sym;
  endfunction

  function automatic void new_plan();
    int word_beats_end;
    int roll;
    plan.seq = next_seq;
    next_seq = next_seq + 1'b1;
    plan.offset = (offset_arg >= 0) ? offset_arg : pick(0, S_MAX);
    plan.thr = SYNC_THR_W'($urandom());
    for (int chunk = 0; chunk < SYNC_WORD_W / 32; chunk++) begin
      plan.word[chunk*32+:32] = $urandom();
    end
    for (int pol = 0; pol < 2; pol++) begin
      plan.kind[pol]  = (kind_arg >= 0) ? kind_e'(kind_arg) : kind_e'(pick(0, KINDS - 1));
      plan.rot[pol]   = pick(0, 3);
      plan.flips[pol] = pick(15, 16);
      if (plan.kind[pol] == KIND_BOUNDARY) plan.thr = 8'h80;
    end

    // lengths around the end of the word
    word_beats_end = (plan.offset + 1) * WORD_BEATS;
    roll = pick(0, 9);
    if (length_mode == 1 || (length_mode == 0 && roll < 2)) begin
      plan.length = pick(1, word_beats_end - 1);
    end else if (length_mode == 2 || (length_mode == 0 && roll < 5)) begin
      plan.length = word_beats_end;
    end else begin
      plan.length = pick(word_beats_end, word_beats_end + 3);
    end
    if (plan.length < 1) plan.length = 1;
    roll = pick(0, 9);
    plan.last_lanes = (roll < 4) ? pick(1, LANES - 1) : ((roll == 4) ? 0 : LANES);
    if (roll == 5) plan.last_lanes = pick(LANES + 1, (1 << LANE_CNT_W) - 1);

    // symbols
    for (int beat = 0; beat < plan.length; beat++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int symbol;
        symbol = beat * LANES + lane;
        for (int pol = 0; pol < 2; pol++) begin
          cplx_t value;
          if (symbol >= SYNC_SPAN * plan.offset && symbol < SYNC_SPAN * (plan.offset + 1)) begin
            value = word_symbol(plan, pol, symbol - SYNC_SPAN * plan.offset);
          end else begin
            value = filler_symbol(plan, pol);
          end
          if (pol == 0) beats[beat].x[lane] = value;
          else beats[beat].y[lane] = value;
        end
      end
    end
  endfunction

  // decision from the word symbols received
  function automatic decision_t judge(input plan_t burst, input logic complete);
    decision_t result;
    result.seq = burst.seq;
    for (int pol = 0; pol < 2; pol++) begin
      longint re;
      longint im;
      longint energy;
      longint cand[4];
      int best;
      re = 0;
      im = 0;
      energy = 0;
      for (int j = 0; j < SYNC_SPAN; j++) begin
        int wi;
        int wq;
        longint yi;
        longint yq;
        wi = word_sign(burst.word, 2 * j);
        wq = word_sign(burst.word, 2 * j + 1);
        yi = longint'(word_i[pol][j]);
        yq = longint'(word_q[pol][j]);
        re += yi * wi + yq * wq;
        im += yq * wi - yi * wq;
        energy += ((yi < 0) ? -yi : yi) + ((yq < 0) ? -yq : yq);
      end
      cand[0] = re;
      cand[1] = -im;
      cand[2] = -re;
      cand[3] = im;
      best = 0;
      for (int rot = 1; rot < 4; rot++) begin
        if (cand[rot] > cand[best]) best = rot;
      end
      result.found[pol] = complete && (cand[best] * 256 > longint'(burst.thr) * energy);
      result.rot[pol]   = result.found[pol] ? 2'(best) : 2'd0;
    end
    return result;
  endfunction

  // what the construction of the burst implies
  function automatic void check_intent(input plan_t burst, input decision_t result,
                                       input logic complete);
    for (int pol = 0; pol < 2; pol++) begin
      logic       want_found;
      logic [1:0] want_rot;
      logic       known;
      known = 1'b1;
      want_found = 1'b0;
      want_rot = 2'd0;
      if (complete) begin
        case (burst.kind[pol])
          KIND_WORD, KIND_FULL: begin
            want_found = 1'b1;
            want_rot   = 2'((4 - burst.rot[pol]) % 4);
          end
          KIND_ZERO: want_found = 1'b0;
          KIND_BOUNDARY: begin
            want_found = (burst.flips[pol] == 15);
            want_rot   = want_found ? 2'((4 - burst.rot[pol]) % 4) : 2'd0;
          end
          KIND_TIE: begin
            // rotations (4 - rot) % 4 and the next one tie, and the lower must win
            int low;
            int high;
            low = (4 - burst.rot[pol]) % 4;
            high = (low + 1) % 4;
            want_found = (128 * 256 > int'(burst.thr) * 128);
            want_rot = want_found ? 2'((low < high) ? low : high) : 2'd0;
          end
          default:   known = 1'b0;
        endcase
      end
      if (known) begin
        intent_checks++;
        if (result.found[pol] !== want_found || result.rot[pol] !== want_rot) begin
          fail($sformatf(
               "model against construction: pol %0d kind %0d found %0d rot %0d, built for %0d %0d",
               pol,
               burst.kind[pol],
               result.found[pol],
               result.rot[pol],
               want_found,
               want_rot
               ));
        end
      end
    end
  endfunction

  // input model, one cycle
  task automatic model_input();
    logic first;
    logic last;
    int lanes;
    int word_last;
    decision_t result;
    if (!in_valid) return;
    first = in_side.side.first;
    last  = in_side.side.last;
    if (first) begin
      model_plan = plan_of_input;
      model_index = 0;
      model_open = 1'b1;
      model_decided = 1'b0;
    end
    check(model_open, "beat outside a burst in the stimulus");
    lanes = LANES;
    if (last && in_side.side.lanes != '0 && int'(in_side.side.lanes) < LANES) begin
      lanes = int'(in_side.side.lanes);
    end
    word_last = SYNC_SPAN * model_plan.offset + SYNC_SPAN - 1;
    for (int lane = 0; lane < lanes; lane++) begin
      int symbol;
      symbol = model_index * LANES + lane;
      if (symbol >= SYNC_SPAN * model_plan.offset && symbol <= word_last) begin
        word_i[0][symbol-SYNC_SPAN*model_plan.offset] = in_data.x[lane].i;
        word_q[0][symbol-SYNC_SPAN*model_plan.offset] = in_data.x[lane].q;
        word_i[1][symbol-SYNC_SPAN*model_plan.offset] = in_data.y[lane].i;
        word_q[1][symbol-SYNC_SPAN*model_plan.offset] = in_data.y[lane].q;
      end
    end
    if (!model_decided && (model_index * LANES + lanes - 1 >= word_last)) begin
      result = judge(model_plan, 1'b1);
      check_intent(model_plan, result, 1'b1);
      result.trigger = now;
      expected.push_back(result);
      model_decided = 1'b1;
    end else if (!model_decided && last) begin
      result = judge(model_plan, 1'b0);
      check_intent(model_plan, result, 1'b0);
      result.trigger = now;
      expected.push_back(result);
      model_decided = 1'b1;
    end
    model_index++;
    if (last) model_open = 1'b0;
  endtask

  // output checks, one cycle
  task automatic model_output();
    check(out_valid == prev_valid, "pass-through valid");
    if (prev_valid) begin
      check(out_data == prev_data && out_side == prev_side, "pass-through beat");
    end
    if (dec_valid) begin
      decision_t want;
      decisions_seen++;
      if (expected.size() == 0) begin
        fail("decision with none expected");
        return;
      end
      want = expected.pop_front();
      check(dec.seq == want.seq, $sformatf("decision seq %0d expected %0d", dec.seq, want.seq));
      check(dec.found_x == want.found[0] && dec.rot_x == want.rot[0], $sformatf(
            "burst %0d X: found %0d rot %0d expected %0d %0d",
            want.seq,
            dec.found_x,
            dec.rot_x,
            want.found[0],
            want.rot[0]
            ));
      check(dec.found_y == want.found[1] && dec.rot_y == want.rot[1], $sformatf(
            "burst %0d Y: found %0d rot %0d expected %0d %0d",
            want.seq,
            dec.found_y,
            dec.rot_y,
            want.found[1],
            want.rot[1]
            ));
      check(ev_absent == {!want.found[1], !want.found[0]}, "absent events");
      check(now - want.trigger <= PASS_LAT + SYNC_LAT, $sformatf(
            "decision %0d cycles after its beat arrived", now - want.trigger));
      if (now - want.trigger - PASS_LAT > latency_max) latency_max = now - want.trigger - PASS_LAT;
      found_count[0] += int'(dec.found_x);
      found_count[1] += int'(dec.found_y);
      rot_count[dec.rot_x]++;
      rot_count[dec.rot_y]++;
    end else begin
      check(ev_absent == 2'b00, "absent event without a decision");
      if (expected.size() != 0 && now - expected[0].trigger > PASS_LAT + SYNC_LAT) begin
        fail($sformatf("decision of burst %0d overdue", expected[0].seq));
        void'(expected.pop_front());
      end
    end
  endtask

  // stimulus for the next cycle
  task automatic drive_next();
    pipe_side_t side;
    logic start_reset;
    start_reset = (reset_at > 0 && now + 1 == reset_at);
    if (start_reset) reset_left = RESET_CYCLES;

    // configuration inputs carry noise except where a burst starts
    sync_word <= {$urandom(), $urandom(), $urandom(), $urandom()};
    sync_off  <= S_W'($urandom());
    sync_thr  <= SYNC_THR_W'($urandom());
    in_data   <= beat_t'({(BEAT_W / 32 + 1) {$urandom()}});
    in_side   <= pipe_side_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    in_valid  <= 1'b0;

    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      if (start_reset) begin
        expected.delete();
        in_burst   = 1'b0;
        gap_left   = 0;
        next_seq   = '0;
        model_open = 1'b0;
      end
      return;
    end
    rst_n <= 1'b1;

    if (!in_burst && gap_left > 0) begin
      gap_left--;
      return;
    end
    if (!in_burst) begin
      if (started == burst_total) begin
        done = 1'b1;
        return;
      end
      new_plan();
      started++;
      in_burst = 1'b1;
      beat_index = 0;
      plan_of_input = plan;
      sync_word <= plan.word;
      sync_off  <= S_W'(plan.offset);
      sync_thr  <= plan.thr;
    end

    side = pipe_side_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    side.side.first = (beat_index == 0);
    side.side.last = (beat_index == plan.length - 1);
    if (beat_index == 0) side.side.seq = plan.seq;
    if (side.side.last) side.side.lanes = LANE_CNT_W'(plan.last_lanes);
    in_valid <= 1'b1;
    in_data  <= beats[beat_index];
    in_side  <= side;
    beat_index++;
    if (beat_index == plan.length) begin
      in_burst = 1'b0;
      gap_left = pick(0, gap_max);
      if (plan.length + gap_left < START_SPACING) gap_left = START_SPACING - plan.length;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      model_input();
      model_output();
    end else if (prev_reset) begin
      check(!out_valid && !dec_valid, "outputs during reset");
    end
    prev_reset = !rst_n;
    prev_valid = in_valid && rst_n;
    prev_data  = in_data;
    prev_side  = in_side;
    drive_next();
    now++;
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "sync";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bursts=%d", burst_total)) burst_total = 300;
    if (!$value$plusargs("offset=%d", offset_arg)) offset_arg = -1;
    if (!$value$plusargs("kind=%s", kind_name)) kind_name = "mixed";
    if (!$value$plusargs("length=%s", length_name)) length_name = "mixed";
    kind_arg = -1;
    for (int kind = 0; kind < KINDS; kind++) begin
      if (kind_name == kind_label(kind_e'(kind))) kind_arg = kind;
    end
    if (kind_arg < 0 && kind_name != "mixed") begin
      $display("FAIL %s unknown kind %s", name, kind_name);
      $fatal(1, "bad plusarg");
    end
    case (length_name)
      "mixed": length_mode = 0;
      "short": length_mode = 1;
      "exact": length_mode = 2;
      "long":  length_mode = 3;
      default: begin
        $display("FAIL %s unknown length %s", name, length_name);
        $fatal(1, "bad plusarg");
      end
    endcase
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 3;
    if (!$value$plusargs("sigma=%d", sigma)) sigma = 40;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    void'($urandom(seed));

    checks = 0;
    intent_checks = 0;
    errors = 0;
    now = 0;
    prev_valid = 1'b0;
    prev_reset = 1'b0;
    decisions_seen = 0;
    latency_max = 0;
    found_count = '{0, 0};
    rot_count = '{0, 0, 0, 0};
    in_burst = 1'b0;
    beat_index = 0;
    gap_left = 0;
    started = 0;
    next_seq = '0;
    reset_left = RESET_CYCLES;
    done = 1'b0;
    model_open = 1'b0;
    model_decided = 1'b1;

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    in_side = '0;
    sync_word = '0;
    sync_off = '0;
    sync_thr = '0;

    while (!done) @(posedge clk);
    repeat (PASS_LAT + SYNC_LAT + 4) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d decisions never came", expected.size()));
    $display(
        "%s: decisions at most %0d cycles after the beat that completes them leaves (limit %0d)",
        name, latency_max, SYNC_LAT);
    $display(
        "%s: %0d bursts, %0d decisions, found X %0d Y %0d, rotations %0d %0d %0d %0d, %0d construction checks",
        name, started, decisions_seen, found_count[0], found_count[1], rot_count[0], rot_count[1],
        rot_count[2], rot_count[3], intent_checks);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
      $finish;
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1, "sync test failed");
    end
  end

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("bursts=%d", limit)) limit = 300;
    limit = limit * (MAX_BEATS + 8) + 1000;
    repeat (limit) @(posedge clk);
    $display("FAIL %s watchdog after %0d cycles", name, limit);
    $fatal(1, "watchdog");
  end

endmodule
