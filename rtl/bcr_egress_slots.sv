module bcr_egress_slots
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // arriving bursts
    input logic             i_open,
    input logic             i_lost,
    input logic [SEQ_W-1:0] i_seq,

    // decisions
    input logic      i_dec_valid,
    input sync_dec_t i_dec,

    // burst being read
    input  logic      i_release,
    output logic      o_head_ready,
    output sync_dec_t o_head_dec
);

  localparam int INDEX_W = $clog2(REC_SLOTS);
  localparam int COUNT_W = $clog2(REC_SLOTS + 1);
  localparam int LOST_DEPTH = 1 << $clog2(ceil_div(SYNC_LAT + 1, START_SPACING) + 1);
  localparam int LOST_W = $clog2(LOST_DEPTH);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic index_t next_index(input index_t index);
    return (int'(index) == REC_SLOTS - 1) ? '0 : index + 1'b1;
  endfunction

  function automatic index_t prev_index(input index_t index);
    return (index == '0) ? index_t'(REC_SLOTS - 1) : index - 1'b1;
  endfunction

  // slot table
  sync_dec_t               slot_dec_r     [ REC_SLOTS];
  logic                    slot_ready_r   [ REC_SLOTS];
  index_t                  head_r;
  index_t                  tail_r;
  index_t                  dec_r;
  logic      [COUNT_W-1:0] count_r;
  logic      [COUNT_W-1:0] waiting_r;

  // seq of bursts that kept no beat and still expect a decision
  logic      [  SEQ_W-1:0] lost_seq_r     [LOST_DEPTH];
  logic      [ LOST_W-1:0] lost_head_r;
  logic      [ LOST_W-1:0] lost_tail_r;
  logic      [   LOST_W:0] lost_count_r;

  logic                    open_slot;
  logic                    retract;
  logic                    hit_slot;
  logic                    hit_lost;
  logic                    newest_decided;
  logic                    lost_push;
  index_t                  newest;

  assign open_slot = i_open && !i_lost;
  assign retract = i_lost && !i_open;
  assign newest = prev_index(tail_r);

  // table reads as one-hot selects, so that no index past the table is ever read
  logic      [SEQ_W-1:0] dec_seq;
  sync_dec_t             head_slot;
  logic                  head_slot_ready;

  always_comb begin
    dec_seq         = '0;
    head_slot       = '0;
    head_slot_ready = 1'b0;
    for (int slot = 0; slot < REC_SLOTS; slot++) begin
      if (index_t'(slot) == dec_r) begin
        dec_seq = slot_dec_r[slot].seq;
      end
      if (index_t'(slot) == head_r) begin
        head_slot       = slot_dec_r[slot];
        head_slot_ready = slot_ready_r[slot];
      end
    end
  end

  assign hit_slot = i_dec_valid && (waiting_r != '0) && (dec_seq == i_dec.seq);
  assign hit_lost = i_dec_valid && !hit_slot && (lost_count_r != '0)
      && (lost_seq_r[lost_head_r] == i_dec.seq);

  // decisions arrive in burst order, so only the newest slot can be the last one waiting
  assign newest_decided = (waiting_r == '0) || ((waiting_r == COUNT_W'(1)) && hit_slot);
  assign lost_push = (i_open && i_lost) || (retract && !newest_decided);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r    <= '0;
      tail_r    <= '0;
      dec_r     <= '0;
      count_r   <= '0;
      waiting_r <= '0;
    end else begin
      if (open_slot) begin
        tail_r <= next_index(tail_r);
      end else if (retract) begin
        tail_r <= newest;
      end

      if (retract && newest_decided) begin
        dec_r <= newest;
      end else if (hit_slot) begin
        dec_r <= next_index(dec_r);
      end

      if (i_release) begin
        head_r <= next_index(head_r);
      end

      count_r <= count_r + COUNT_W'(open_slot) - COUNT_W'(retract) - COUNT_W'(i_release);
      waiting_r <= waiting_r + COUNT_W'(open_slot) - COUNT_W'(hit_slot)
          - COUNT_W'(retract && !newest_decided);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < REC_SLOTS; slot++) begin
        slot_ready_r[slot] <= 1'b0;
      end
    end else begin
      if (open_slot) begin
        slot_ready_r[tail_r] <= 1'b0;
      end
      if (hit_slot) begin
        slot_ready_r[dec_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (open_slot) begin
      slot_dec_r[tail_r].seq <= i_seq;
    end
    if (hit_slot) begin
      slot_dec_r[dec_r].found_x <= i_dec.found_x;
      slot_dec_r[dec_r].rot_x   <= i_dec.rot_x;
      slot_dec_r[dec_r].found_y <= i_dec.found_y;
      slot_dec_r[dec_r].rot_y   <= i_dec.rot_y;
    end
  end

  assign o_head_ready = (count_r != '0) && head_slot_ready;
  assign o_head_dec   = head_slot;

  // lost bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_head_r  <= '0;
      lost_tail_r  <= '0;
      lost_count_r <= '0;
    end else begin
      if (lost_push) begin
        lost_tail_r <= lost_tail_r + 1'b1;
      end
      if (hit_lost) begin
        lost_head_r <= lost_head_r + 1'b1;
      end
      lost_count_r <= lost_count_r + (LOST_W + 1)'(lost_push) - (LOST_W + 1)'(hit_lost);
    end
  end

  always_ff @(posedge i_clk) begin
    if (lost_push) begin
      lost_seq_r[lost_tail_r] <= i_seq;
    end
  end

  // checks
  property p_slots_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) open_slot |-> (int'(count_r) < REC_SLOTS);
  endproperty

  property p_retract_newest;
    @(posedge i_clk) disable iff (!i_rst_n)
        retract |-> ((count_r != '0) && (slot_dec_r[newest].seq == i_seq));
  endproperty

  property p_release_ready;
    @(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_head_ready;
  endproperty

  property p_release_not_retracted;
    @(posedge i_clk) disable iff (!i_rst_n) (i_release && retract) |-> (count_r > COUNT_W'(1));
  endproperty

  property p_decision_found;
    @(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> (hit_slot || hit_lost);
  endproperty

  property p_lost_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
        lost_push |-> ((int'(lost_count_r) < LOST_DEPTH) || hit_lost);
  endproperty

  property p_waiting_bound;
    @(posedge i_clk) disable iff (!i_rst_n) waiting_r <= count_r;
  endproperty

  a_slots_overflow :
  assert property (p_slots_overflow);
  a_retract_newest :
  assert property (p_retract_newest);
  a_release_ready :
  assert property (p_release_ready);
  a_release_not_retracted :
  assert property (p_release_not_retracted);
  a_decision_found :
  assert property (p_decision_found);
  a_lost_overflow :
  assert property (p_lost_overflow);
  a_waiting_bound :
  assert property (p_waiting_bound);

endmodule
