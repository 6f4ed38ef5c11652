module bcr_sync
  import bcr_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [SYNC_WORD_W-1:0] i_sync_word,
    input logic [        S_W-1:0] i_sync_off,
    input logic [ SYNC_THR_W-1:0] i_sync_thr,

    input logic       i_valid,
    input beat_t      i_data,
    input pipe_side_t i_side,

    output logic       o_valid,
    output beat_t      o_data,
    output pipe_side_t o_side,

    // decisions
    output logic      o_dec_valid,
    output sync_dec_t o_dec,

    // events
    output logic [1:0] o_ev_sync_absent
);

  localparam int WORD_BEATS = SYNC_SPAN / LANES;
  localparam int PART_W = max2(1, $clog2(WORD_BEATS));
  localparam int INDEX_LIMIT = (S_MAX + 1) * WORD_BEATS;
  localparam int INDEX_W = $clog2(INDEX_LIMIT + 1);
  localparam int TERM_W = SYM_W + 2;
  localparam int CORR_W = TERM_W + $clog2(SYNC_SPAN);
  localparam int ENERGY_W = SYM_W + 1 + $clog2(SYNC_SPAN);
  localparam int LIMIT_W = ENERGY_W + SYNC_THR_W;
  localparam int CMP_W = CORR_W + SYNC_THR_W + 1;
  localparam int TREE_STAGES = 2;

  typedef logic [2*LANES-1:0] word_part_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic signed [CMP_W-1:0] cmp_t;

  typedef struct packed {
    logic                  word;
    logic                  restart;
    logic                  decide;
    logic                  short_burst;
    logic [SYNC_THR_W-1:0] thr;
    logic [SEQ_W-1:0]      seq;
  } tag_t;

  typedef struct packed {
    corr_t              best_low;
    logic               rot_low;
    corr_t              best_high;
    logic               rot_high;
    logic [LIMIT_W-1:0] limit;
  } pick_t;

  // pass-through
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= i_data;
    o_side <= i_side;
  end

  // burst position
  logic                         burst_open_r;
  logic       [    INDEX_W-1:0] index_r;
  logic       [        S_W-1:0] offset_r;
  logic       [ SYNC_THR_W-1:0] thr_r;
  logic       [SYNC_WORD_W-1:0] word_r;
  logic       [      SEQ_W-1:0] seq_r;

  logic                         beat_first;
  logic                         beat_live;
  logic                         beat_last;
  logic                         beat_full;
  logic       [    INDEX_W-1:0] index;
  logic       [    INDEX_W-1:0] word_start;
  logic       [    INDEX_W-1:0] word_end;
  logic       [     PART_W-1:0] part;
  logic       [SYNC_WORD_W-1:0] word;
  logic                         in_word;
  logic                         decide_word;
  logic                         decide_short;
  word_part_t                   word_part;
  tag_t                         tag;

  assign beat_first = i_valid && i_side.side.first;
  assign beat_live = i_valid && (i_side.side.first || burst_open_r);
  assign beat_last = beat_live && i_side.side.last;
  assign beat_full = (lane_count(i_side.side.last, i_side.side.lanes) == LANE_CNT_W'(LANES));

  assign index = beat_first ? '0 : index_r;
  assign word = beat_first ? i_sync_word : word_r;
  assign word_start = INDEX_W'(beat_first ? i_sync_off : offset_r) * INDEX_W'(WORD_BEATS);
  assign word_end = word_start + INDEX_W'(WORD_BEATS - 1);
  assign part = PART_W'(index - word_start);
  assign in_word = (index >= word_start) && (index <= word_end);

  assign decide_word = beat_live && (index == word_end) && beat_full;
  assign decide_short = beat_last && !decide_word && (index <= word_end);

  always_comb begin
    word_part = word[0+:2*LANES];
    for (int beat = 1; beat < WORD_BEATS; beat++) begin
      if (int'(part) == beat) begin
        word_part = word[beat*2*LANES+:2*LANES];
      end
    end
  end

  always_comb begin
    tag.word        = beat_live && in_word;
    tag.restart     = (part == '0);
    tag.decide      = decide_word || decide_short;
    tag.short_burst = decide_short;
    tag.thr         = beat_first ? i_sync_thr : thr_r;
    tag.seq         = beat_first ? i_side.side.seq : seq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_open_r <= 1'b0;
      index_r      <= '0;
    end else if (beat_live) begin
      burst_open_r <= !i_side.side.last;
      index_r      <= (int'(index) == INDEX_LIMIT) ? index : index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_first) begin
      offset_r <= i_sync_off;
      thr_r    <= i_sync_thr;
      word_r   <= i_sync_word;
      seq_r    <= i_side.side.seq;
    end
  end

  // correlation trees
  localparam int FAN = 4;
  localparam int BLOCKS = LANES / (FAN * FAN);
  localparam int BLOCK_W = TERM_W + 2 * $clog2(FAN);
  localparam int BLOCK_E_W = SYM_W + 1 + 2 * $clog2(FAN);

  logic signed [  BLOCK_W-1:0] block_re_x[BLOCKS];
  logic signed [  BLOCK_W-1:0] block_im_x[BLOCKS];
  logic        [BLOCK_E_W-1:0] block_e_x [BLOCKS];
  logic signed [  BLOCK_W-1:0] block_re_y[BLOCKS];
  logic signed [  BLOCK_W-1:0] block_im_y[BLOCKS];
  logic        [BLOCK_E_W-1:0] block_e_y [BLOCKS];

  bcr_sync_corr #(
      .FAN      (FAN),
      .BLOCKS   (BLOCKS),
      .TERM_W   (TERM_W),
      .BLOCK_W  (BLOCK_W),
      .BLOCK_E_W(BLOCK_E_W)
  ) u_corr_x (
      .i_clk   (i_clk),
      .i_lanes (i_data.x),
      .i_word  (word_part),
      .o_re    (block_re_x),
      .o_im    (block_im_x),
      .o_energy(block_e_x)
  );

  bcr_sync_corr #(
      .FAN      (FAN),
      .BLOCKS   (BLOCKS),
      .TERM_W   (TERM_W),
      .BLOCK_W  (BLOCK_W),
      .BLOCK_E_W(BLOCK_E_W)
  ) u_corr_y (
      .i_clk   (i_clk),
      .i_lanes (i_data.y),
      .i_word  (word_part),
      .o_re    (block_re_y),
      .o_im    (block_im_y),
      .o_energy(block_e_y)
  );

  // tags beside the trees
  tag_t tag_r      [TREE_STAGES];
  logic tag_valid_r[TREE_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < TREE_STAGES; stage++) begin
        tag_valid_r[stage] <= 1'b0;
      end
    end else begin
      tag_valid_r[0] <= tag.word || tag.decide;
      for (int stage = 1; stage < TREE_STAGES; stage++) begin
        tag_valid_r[stage] <= tag_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= tag;
    for (int stage = 1; stage < TREE_STAGES; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  // word sums, the last tree level folded into the accumulation
  function automatic corr_t sum_blocks(input corr_t start,
                                       input logic signed [BLOCK_W-1:0] blocks[BLOCKS]);
    corr_t sum;
    sum = start;
    for (int block = 0; block < BLOCKS; block++) begin
      sum = sum + CORR_W'(blocks[block]);
    end
    return sum;
  endfunction

  function automatic energy_t sum_energy(input energy_t start,
                                         input logic [BLOCK_E_W-1:0] blocks[BLOCKS]);
    energy_t sum;
    sum = start;
    for (int block = 0; block < BLOCKS; block++) begin
      sum = sum + ENERGY_W'(blocks[block]);
    end
    return sum;
  endfunction

  corr_t                    acc_re_x_r;
  corr_t                    acc_im_x_r;
  energy_t                  acc_e_x_r;
  corr_t                    acc_re_y_r;
  corr_t                    acc_im_y_r;
  energy_t                  acc_e_y_r;
  logic                     acc_decide_r;
  logic                     acc_short_r;
  logic    [SYNC_THR_W-1:0] acc_thr_r;
  logic    [     SEQ_W-1:0] acc_seq_r;

  logic                     acc_word;
  logic                     acc_restart;

  assign acc_word    = tag_valid_r[TREE_STAGES-1] && tag_r[TREE_STAGES-1].word;
  assign acc_restart = tag_r[TREE_STAGES-1].restart;

  always_ff @(posedge i_clk) begin
    if (acc_word) begin
      acc_re_x_r <= sum_blocks(acc_restart ? '0 : acc_re_x_r, block_re_x);
      acc_im_x_r <= sum_blocks(acc_restart ? '0 : acc_im_x_r, block_im_x);
      acc_e_x_r  <= sum_energy(acc_restart ? '0 : acc_e_x_r, block_e_x);
      acc_re_y_r <= sum_blocks(acc_restart ? '0 : acc_re_y_r, block_re_y);
      acc_im_y_r <= sum_blocks(acc_restart ? '0 : acc_im_y_r, block_im_y);
      acc_e_y_r  <= sum_energy(acc_restart ? '0 : acc_e_y_r, block_e_y);
    end
    acc_short_r <= tag_r[TREE_STAGES-1].short_burst;
    acc_thr_r   <= tag_r[TREE_STAGES-1].thr;
    acc_seq_r   <= tag_r[TREE_STAGES-1].seq;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_decide_r <= 1'b0;
    end else begin
      acc_decide_r <= tag_valid_r[TREE_STAGES-1] && tag_r[TREE_STAGES-1].decide;
    end
  end

  // candidates in pairs
  function automatic pick_t pick_pair(input corr_t re, input corr_t im, input energy_t energy,
                                      input logic [SYNC_THR_W-1:0] thr);
    pick_t pick;
    corr_t neg_re;
    corr_t neg_im;
    neg_re         = -re;
    neg_im         = -im;

    // rotation 0 against 1, then 2 against 3, each keeping the lower on a tie
    pick.rot_low   = neg_im > re;
    pick.best_low  = pick.rot_low ? neg_im : re;
    pick.rot_high  = im > neg_re;
    pick.best_high = pick.rot_high ? im : neg_re;
    pick.limit     = LIMIT_W'(energy) * LIMIT_W'(thr);
    return pick;
  endfunction

  pick_t             pick_x_r;
  pick_t             pick_y_r;
  logic              pick_decide_r;
  logic              pick_short_r;
  logic  [SEQ_W-1:0] pick_seq_r;

  always_ff @(posedge i_clk) begin
    pick_x_r     <= pick_pair(acc_re_x_r, acc_im_x_r, acc_e_x_r, acc_thr_r);
    pick_y_r     <= pick_pair(acc_re_y_r, acc_im_y_r, acc_e_y_r, acc_thr_r);
    pick_short_r <= acc_short_r;
    pick_seq_r   <= acc_seq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_decide_r <= 1'b0;
    end else begin
      pick_decide_r <= acc_decide_r;
    end
  end

  // decision
  function automatic logic [2:0] decide(input pick_t pick, input logic short_burst);
    logic  high;
    corr_t best;
    logic  found;
    high  = pick.best_high > pick.best_low;
    best  = high ? pick.best_high : pick.best_low;
    found = !short_burst && ((cmp_t'(best) <<< SYNC_THR_W) > cmp_t'({1'b0, pick.limit}));
    return found ? {high, high ? pick.rot_high : pick.rot_low, 1'b1} : 3'b000;
  endfunction

  logic [2:0] decision_x;
  logic [2:0] decision_y;

  assign decision_x = decide(pick_x_r, pick_short_r);
  assign decision_y = decide(pick_y_r, pick_short_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid      <= 1'b0;
      o_ev_sync_absent <= '0;
    end else begin
      o_dec_valid      <= pick_decide_r;
      o_ev_sync_absent <= pick_decide_r ? {!decision_y[0], !decision_x[0]} : 2'b00;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec.seq     <= pick_seq_r;
    o_dec.found_x <= decision_x[0];
    o_dec.rot_x   <= decision_x[2:1];
    o_dec.found_y <= decision_y[0];
    o_dec.rot_y   <= decision_y[2:1];
  end

  // checks
  logic [3:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + 4'(beat_first) - 4'(o_dec_valid);
    end
  end

  initial begin
    assert (SYNC_SPAN % LANES == 0 && LANES % 16 == 0)
    else $error("bcr_sync: LANES must divide %0d and be a multiple of 16", SYNC_SPAN);
  end

  property p_pass_latency;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (o_valid == $past(
        i_valid
    ));
  endproperty

  property p_first_opens;
    @(posedge i_clk) disable iff (!i_rst_n) beat_first |-> !burst_open_r;
  endproperty

  property p_beat_in_burst;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_side.side.first || burst_open_r);
  endproperty

  property p_decision_has_burst;
    @(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |-> (pending_r != '0);
  endproperty

  property p_pending_bound;
    @(posedge i_clk) disable iff (!i_rst_n) int'(pending_r) <= TREE_STAGES + 4;
  endproperty

  property p_absent_rotation;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_dec_valid |-> ((o_dec.found_x || o_dec.rot_x == '0)
            && (o_dec.found_y || o_dec.rot_y == '0));
  endproperty

  a_pass_latency :
  assert property (p_pass_latency);
  a_first_opens :
  assert property (p_first_opens);
  a_beat_in_burst :
  assert property (p_beat_in_burst);
  a_decision_has_burst :
  assert property (p_decision_has_burst);
  a_pending_bound :
  assert property (p_pending_bound);
  a_absent_rotation :
  assert property (p_absent_rotation);

endmodule
