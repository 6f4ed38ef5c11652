module bcr_tr_ingress
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic     i_s_tvalid,
    input tr_beat_t i_s_tdata,

    // grants
    input  logic      i_g_tvalid,
    input  tr_grant_t i_g_tdata,
    output logic      o_g_tready,

    // time and beat stream
    output logic     [      TR_TS_W-1:0] o_now,
    output logic                         o_beat_valid,
    output tr_beat_t                     o_beat,
    output logic     [TR_BEAT_IDX_W-1:0] o_beat_idx,

    // window hand-over
    output logic    o_win_start,
    output tr_win_t o_win,

    // delay line output
    output logic                         o_dl_valid,
    output tr_beat_t                     o_dl_beat,
    output logic     [TR_BEAT_IDX_W-1:0] o_dl_idx,

    output tr_events_t o_events
);

  localparam int IDX_W = TR_BEAT_IDX_W;
  localparam int SHIFT = TR_LANE_SHIFT;
  localparam int PTR_W = $clog2(TR_GRANTS);
  localparam int COUNT_W = TR_GRANT_CNT_W;
  localparam int DL_DELAY = TR_DL_CYCLES - 1;
  localparam int DL_W = TR_BEAT_W + IDX_W;
  localparam int SPAN_AFTER_W = TR_HW_W + 2;

  if ((1 << SHIFT) != LANES) begin : g_bad_lanes
    $error("bcr_tr_ingress: LANES %0d is not a power of two", LANES);
  end

  if ((1 << PTR_W) != TR_GRANTS) begin : g_bad_grants
    $error("bcr_tr_ingress: TR_GRANTS %0d is not a power of two", TR_GRANTS);
  end

  // time base, beat 0 at the port in the first cycle after reset
  logic [IDX_W-1:0] now_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_idx_r <= '0;
    end else begin
      now_idx_r <= now_idx_r + 1'b1;
    end
  end

  assign o_now = {now_idx_r, SHIFT'(0)};

  // input register, a cycle without tvalid is a beat of zeros
  tr_beat_t             beat_r;
  logic     [IDX_W-1:0] beat_idx_r;
  logic                 beat_valid_r;

  always_ff @(posedge i_clk) begin
    beat_r     <= i_s_tvalid ? i_s_tdata : '0;
    beat_idx_r <= now_idx_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= 1'b1;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign o_beat_idx = beat_idx_r;

  // queue state
  tr_win_t                queue_r      [TR_GRANTS];
  logic    [   PTR_W-1:0] write_ptr_r;
  logic    [   PTR_W-1:0] read_ptr_r;
  logic    [ COUNT_W-1:0] count_r;
  logic                   ready_r;
  logic                   win_start_r;
  logic    [TR_SEQ_W-1:0] seq_r;

  // last accepted grant
  logic                   prev_valid_r;
  logic    [ TR_TS_W-1:0] prev_start_r;
  logic    [   IDX_W-1:0] prev_last_r;

  // A handed-over entry is freed at the end of its hand-over cycle, so a full
  // queue takes a grant again from the cycle after it.
  assign o_g_tready = i_rst_n && ready_r && (count_r < COUNT_W'(TR_GRANTS));

  // grant checks, all in the handshake cycle
  tr_grant_t                    grant;
  logic                         take;
  logic      [     TR_TS_W-1:0] half_ts;
  logic      [     TR_TS_W-1:0] lead_sum;
  logic      [     TR_TS_W-1:0] gap_sum;
  logic      [     TR_TS_W-1:0] order_diff;
  logic      [     TR_TS_W-1:0] first_ts;
  logic      [       IDX_W-1:0] lead;
  logic      [       IDX_W-1:0] gap;
  logic      [       IDX_W-1:0] first_beat;
  logic      [       IDX_W-1:0] last_beat;
  logic      [SPAN_AFTER_W-1:0] after_low;
  logic                         range_bad;
  logic                         late_bad;
  logic                         order_bad;
  logic                         overlap_bad;
  logic                         accept;

  assign grant = i_g_tdata;
  assign take = i_g_tvalid && o_g_tready;
  assign half_ts = TR_TS_W'(grant.half);

  assign range_bad = (grant.len < TR_LEN_W'(TR_L_MIN))
      || (grant.half < TR_HW_W'(TR_W_MIN))
      || (grant.half > TR_HW_W'(TR_W_MAX));

  // FB = (T0 - W - 2) >> SHIFT, and T0 - W - 2 - (x << SHIFT) = T0 + ~W + ~(x << SHIFT), so each
  // difference of FB to a beat index is one three-operand add with the index's low bits zero
  assign lead_sum = grant.start + ~half_ts + ~o_now;
  assign gap_sum = grant.start + ~half_ts + ~{prev_last_r, SHIFT'(0)};
  assign order_diff = grant.start - prev_start_r;
  assign lead = lead_sum[TR_TS_W-1:SHIFT];
  assign gap = gap_sum[TR_TS_W-1:SHIFT];

  assign late_bad = $signed(lead) < $signed(IDX_W'(TR_GRANT_LEAD));
  assign order_bad = $signed(order_diff) <= 0;
  assign overlap_bad = $signed(gap) < $signed(IDX_W'(TR_SPAN_GAP));

  assign first_ts = grant.start - half_ts - TR_TS_W'(TR_SPAN_BEFORE);
  assign first_beat = first_ts[TR_TS_W-1:SHIFT];

  logic unused_ok;
  assign unused_ok = &{1'b0, lead_sum[SHIFT-1:0], gap_sum[SHIFT-1:0], first_ts[SHIFT-1:0]};

  // LB = (T0 + W + 4) // LANES + ceil(L / LANES), split at the beat boundary so that it is one
  // multi-operand add rather than two in series
  assign after_low = SPAN_AFTER_W'(grant.start[SHIFT-1:0]) + SPAN_AFTER_W'(grant.half)
      + SPAN_AFTER_W'(TR_SPAN_AFTER);
  assign last_beat = grant.start[TR_TS_W-1:SHIFT] + IDX_W'(after_low >> SHIFT)
      + IDX_W'(grant.len >> SHIFT) + IDX_W'(grant.len[SHIFT-1:0] != '0);

  assign accept = take && !range_bad && !late_bad && !(prev_valid_r && (order_bad || overlap_bad));

  // queue entries: every taken grant fills the free slot, which only an accepted one keeps
  tr_win_t entry;

  assign entry.seq = seq_r;
  assign entry.grant = grant;
  assign entry.first_beat = first_beat;
  assign entry.last_beat = last_beat;

  always_ff @(posedge i_clk) begin
    if (take) begin
      queue_r[write_ptr_r] <= entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      prev_start_r <= grant.start;
      prev_last_r  <= last_beat;
    end
  end

  // hand-over, the head is due when beat FB is at the port and leaves a cycle later
  tr_win_t head;
  logic    due;
  logic    pop;

  assign head = queue_r[read_ptr_r];
  assign due  = (count_r != '0) && !win_start_r && (head.first_beat == now_idx_r);
  assign pop  = win_start_r;

  // queue control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      count_r      <= '0;
      ready_r      <= 1'b0;
      win_start_r  <= 1'b0;
      seq_r        <= '0;
      prev_valid_r <= 1'b0;
    end else begin
      ready_r     <= 1'b1;
      win_start_r <= due;
      if (accept) begin
        write_ptr_r  <= write_ptr_r + 1'b1;
        seq_r        <= seq_r + 1'b1;
        prev_valid_r <= 1'b1;
      end
      if (pop) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(accept) - COUNT_W'(pop);
    end
  end

  // The head is registered for the hand-over, because the read of the queue
  // left too little of the cycle for a unit output. It is the same entry in
  // the cycle of o_win_start, because the head was due a cycle before and
  // only a pop moves it. o_win is meant with o_win_start alone.
  tr_win_t win_r;

  always_ff @(posedge i_clk) begin
    win_r <= head;
  end

  assign o_win_start = win_start_r;
  assign o_win = win_r;

  // events, one cycle after the grant or the gap
  tr_events_t events_nxt;
  tr_events_t events_r;

  always_comb begin
    events_nxt = '0;
    events_nxt.grant = accept;
    events_nxt.range = take && range_bad;
    events_nxt.late = take && !range_bad && late_bad;
    events_nxt.order = take && !range_bad && !late_bad && prev_valid_r && order_bad;
    events_nxt.overlap = take && !range_bad && !late_bad && prev_valid_r && !order_bad
        && overlap_bad;
    events_nxt.gap = !i_s_tvalid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= events_nxt;
    end
  end

  assign o_events = events_r;

  // delay line, every beat written
  logic [DL_W-1:0] dl_data;

  bcr_delay_line #(
      .WIDTH(DL_W),
      .DELAY(DL_DELAY)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_valid_r),
      .i_data ({beat_idx_r, beat_r}),
      .o_valid(o_dl_valid),
      .o_data (dl_data)
  );

  assign o_dl_beat = dl_data[TR_BEAT_W-1:0];
  assign o_dl_idx  = dl_data[DL_W-1:TR_BEAT_W];

  // checks
  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(TR_GRANTS);
  endproperty

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0);
  endproperty

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> count_r < COUNT_W'(TR_GRANTS);
  endproperty

  property p_head_not_passed;
    @(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) && !pop |-> $signed(
        head.first_beat - now_idx_r
    ) >= 0;
  endproperty

  property p_handover_at_first_beat;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_win_start |-> o_beat_valid && (o_win.first_beat == o_beat_idx);
  endproperty

  property p_span_gap;
    @(posedge i_clk) disable iff (!i_rst_n) accept && prev_valid_r |-> $signed(
        first_beat - prev_last_r
    ) >= $signed(
        IDX_W'(TR_SPAN_GAP)
    );
  endproperty

  property p_win_is_head;
    @(posedge i_clk) disable iff (!i_rst_n) o_win_start |-> o_win == head;
  endproperty

  // the input index counts up by one a cycle from reset, and a valid word was written since
  property p_dl_index;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_dl_valid |-> o_dl_idx == beat_idx_r - IDX_W'(DL_DELAY);
  endproperty

  a_count_range :
  assert property (p_count_range);
  a_no_underflow :
  assert property (p_no_underflow);
  a_no_overflow :
  assert property (p_no_overflow);
  a_head_not_passed :
  assert property (p_head_not_passed);
  a_handover_at_first_beat :
  assert property (p_handover_at_first_beat);
  a_span_gap :
  assert property (p_span_gap);
  a_dl_index :
  assert property (p_dl_index);
  a_win_is_head :
  assert property (p_win_is_head);

endmodule
