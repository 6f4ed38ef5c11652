module bcr_tr_limit_check
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input tr_beat_t    i_beat,
    input logic        i_dec_valid,
    input tr_dec_t     i_dec,
    input logic        i_desc_pop,
    input logic        i_phase_pop
);

  localparam int IDX_W = TR_BEAT_IDX_W;
  localparam int DEPTH = TR_PHASE_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam logic signed [TR_PHI_W-1:0] SYMBOL = TR_PHI_W'(1 << TR_PHI_FRAC);

  // beat stream as the ingress gives it
  logic             beat_valid_r;
  logic [IDX_W-1:0] beat_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_idx_r   <= '1;
    end else begin
      beat_valid_r <= 1'b1;
      beat_idx_r   <= beat_idx_r + 1'b1;
    end
  end

  logic      desc_valid;
  tr_desc_t  desc;
  logic      phase_valid;
  tr_phase_t phase;

  bcr_tr_timing u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (beat_valid_r),
      .i_beat       (i_beat),
      .i_beat_idx   (beat_idx_r),
      .i_dec_valid  (i_dec_valid),
      .i_dec        (i_dec),
      .o_desc_valid (desc_valid),
      .o_desc       (desc),
      .i_desc_pop   (i_desc_pop),
      .o_phase_valid(phase_valid),
      .o_phase      (phase),
      .i_phase_pop  (i_phase_pop)
  );

  // engine and queue state, connected by the script after flattening, where the rule's inputs
  // are cut to free values
  logic                                           probe_strong;
  logic                                           probe_weak;
  logic        [                15:0]             probe_pt;
  logic        [                15:0]             probe_p1;
  logic        [                15:0]             probe_pref;
  logic        [                 7:0]             probe_rule;
  logic        [                 7:0]             probe_tail;
  logic signed [        TR_PHI_W-1:0]             probe_phi;
  logic signed [        TR_PHI_W-1:0]             probe_base;
  logic                                           probe_lim;
  logic                                           probe_push;
  tr_phase_t                                      probe_entry;
  logic        [               PTR_W:0]           probe_count;
  logic        [             PTR_W-1:0]           probe_wr;
  logic        [             PTR_W-1:0]           probe_rd;
  logic        [DEPTH-1:0][$bits(tr_phase_t)-1:0] probe_mem;

  bcr_tr_limit_sva u_limit_sva (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rule_valid(probe_rule[7]),
      .i_rule_first(probe_rule[6]),
      .i_rule_found(probe_rule[4]),
      .i_strong    (probe_strong),
      .i_weak      (probe_weak),
      .i_pt        (probe_pt),
      .i_p1        (probe_p1),
      .i_pref      (probe_pref),
      .i_phi       (probe_phi),
      .i_base      (probe_base),
      .i_limit     (probe_lim),
      .i_tail_valid(probe_tail[7]),
      .i_push      (probe_push),
      .i_entry     (probe_entry)
  );

  bcr_tr_timing_sva u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_phase_valid(phase_valid),
      .o_phase      (phase)
  );

  // The proof starts in reset, queues are read only when they hold an entry, and the phase
  // queue is read in time, as the interpolator does. The determinant's phase has 15 bits.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_desc_pop || desc_valid);
    assume (!i_phase_pop || phase_valid);
    assume (!i_rst_n || !probe_push || (int'(probe_count) < DEPTH) || i_phase_pop);
    assume (!probe_p1[15]);
  end

  // lemmas: the queue's count matches its pointers and every entry it holds is within the
  // limit
  function automatic logic held(input tr_phase_t entry);
    return ($signed(entry.drift) >= -SYMBOL) && ($signed(entry.drift) <= SYMBOL);
  endfunction

  logic slots_held;

  always_comb begin
    tr_phase_t        entry;
    logic [PTR_W-1:0] offset;
    slots_held = 1'b1;
    for (int slot = 0; slot < DEPTH; slot++) begin
      entry  = probe_mem[slot];
      offset = PTR_W'(slot) - probe_rd;
      if (((PTR_W + 1)'(offset) < probe_count) && !held(entry)) begin
        slots_held = 1'b0;
      end
    end
  end

  a_count :
  assert property (@(posedge i_clk) !i_rst_n
                   || ((int'(probe_count) <= DEPTH) && (probe_wr - probe_rd == PTR_W'(probe_count))));
  a_slots :
  assert property (@(posedge i_clk) !i_rst_n || slots_held);

  // reachability
  logic limit_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_seen_r <= 1'b0;
    end else if (phase_valid && i_phase_pop && phase.limit) begin
      limit_seen_r <= 1'b1;
    end
  end

  c_high :
  cover property (@(posedge i_clk) started_r && i_rst_n && phase_valid && phase.limit
                  && (phase.drift == SYMBOL));
  c_low :
  cover property (@(posedge i_clk) started_r && i_rst_n && phase_valid && phase.limit
                  && (phase.drift == -SYMBOL));
  c_next_burst :
  cover property (@(posedge i_clk) started_r && i_rst_n && limit_seen_r && phase_valid
                  && !phase.limit && (phase.drift != 0));

endmodule
