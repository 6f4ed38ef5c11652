module bcr_tr_ingress_sva
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter bit LINE = 1'b1
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_s_tvalid,
    input tr_beat_t                     i_s_tdata,
    input logic                         i_g_tvalid,
    input tr_grant_t                    i_g_tdata,
    input logic                         i_pick,
    input logic                         o_g_tready,
    input logic     [      TR_TS_W-1:0] o_now,
    input logic                         o_beat_valid,
    input tr_beat_t                     o_beat,
    input logic     [TR_BEAT_IDX_W-1:0] o_beat_idx,
    input logic                         o_win_start,
    input tr_win_t                      o_win,
    input logic                         o_dl_valid,
    input tr_beat_t                     o_dl_beat,
    input logic     [TR_BEAT_IDX_W-1:0] o_dl_idx,
    input tr_events_t                   o_events
);

  localparam int IDX_W = TR_BEAT_IDX_W;
  localparam int SHIFT = TR_LANE_SHIFT;
  localparam int PTR_W = $clog2(TR_GRANTS);
  localparam int COUNT_W = $clog2(TR_GRANTS + 1);
  localparam int SINCE_W = $clog2(TR_DL_CYCLES + 1);

  // time since reset, beat 0 at the port in the first cycle after it
  logic [  IDX_W-1:0] now_r;
  logic [SINCE_W-1:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r   <= '0;
      since_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (since_r != SINCE_W'(TR_DL_CYCLES)) begin
        since_r <= since_r + 1'b1;
      end
    end
  end

  // grant checks from the specification's formulas
  tr_grant_t                grant;
  logic      [TR_TS_W-1:0]  first_ts;
  logic      [TR_TS_W-1:0]  lead_sum;
  logic      [TR_TS_W-1:0]  gap_sum;
  logic      [TR_HW_W+1:0]  after_low;
  logic      [  IDX_W-1:0]  first_beat;
  logic      [  IDX_W-1:0]  last_beat;
  logic                     ready;
  logic                     take;
  logic                     range_bad;
  logic                     late_bad;
  logic                     order_bad;
  logic                     overlap_bad;
  logic                     accept;
  logic                     prev_valid_r;
  logic      [TR_TS_W-1:0]  prev_start_r;
  logic      [  IDX_W-1:0]  prev_last_r;
  logic      [COUNT_W-1:0]  count_r;

  // The differences to FB are three-operand sums and LB is split at the beat boundary. The task
  // identity proves these forms equal to the specification's, and a model of the same shape keeps
  // the bounded proof within its time.
  assign grant = i_g_tdata;
  assign first_ts = grant.start - TR_TS_W'(grant.half) - TR_TS_W'(TR_SPAN_BEFORE);
  assign first_beat = IDX_W'(first_ts >> SHIFT);
  assign lead_sum = grant.start + ~TR_TS_W'(grant.half) + ~{now_r, SHIFT'(0)};
  assign gap_sum = grant.start + ~TR_TS_W'(grant.half) + ~{prev_last_r, SHIFT'(0)};
  assign after_low = (TR_HW_W + 2)'(grant.start[SHIFT-1:0]) + (TR_HW_W + 2)'(grant.half)
      + (TR_HW_W + 2)'(TR_SPAN_AFTER);
  assign last_beat = grant.start[TR_TS_W-1:SHIFT] + IDX_W'(after_low >> SHIFT)
      + IDX_W'(grant.len >> SHIFT) + IDX_W'(grant.len[SHIFT-1:0] != '0);

  assign ready = i_rst_n && (since_r != '0) && (count_r < COUNT_W'(TR_GRANTS));
  assign take = i_g_tvalid && ready;
  assign range_bad = (int'(grant.len) < TR_L_MIN) || (int'(grant.half) < TR_W_MIN)
      || (int'(grant.half) > TR_W_MAX);
  assign late_bad = $signed(lead_sum[TR_TS_W-1:SHIFT]) < $signed(IDX_W'(TR_GRANT_LEAD));
  assign order_bad = prev_valid_r && ($signed(grant.start - prev_start_r) <= 0);
  assign overlap_bad = prev_valid_r
      && ($signed(gap_sum[TR_TS_W-1:SHIFT]) < $signed(IDX_W'(TR_SPAN_GAP)));
  assign accept = take && !range_bad && !late_bad && !order_bad && !overlap_bad;

  // accepted grants in order, each leaves in the cycle after beat FB is at the port
  tr_win_t                 queue_r   [TR_GRANTS];
  logic    [   PTR_W-1:0]  head_r;
  logic    [   PTR_W-1:0]  tail_r;
  logic    [TR_SEQ_W-1:0]  seq_r;
  tr_win_t                 entry;
  tr_win_t                 head;
  logic                    due;

  assign entry.seq = seq_r;
  assign entry.grant = grant;
  assign entry.first_beat = first_beat;
  assign entry.last_beat = last_beat;

  assign head = queue_r[head_r];
  assign due = (count_r != '0) && (since_r != '0) && (head.first_beat == now_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_r[tail_r] <= entry;
      prev_start_r    <= grant.start;
      prev_last_r     <= last_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      tail_r       <= '0;
      seq_r        <= '0;
      count_r      <= '0;
      prev_valid_r <= 1'b0;
    end else begin
      if (accept) begin
        tail_r       <= tail_r + 1'b1;
        seq_r        <= seq_r + 1'b1;
        prev_valid_r <= 1'b1;
      end
      if (due) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(accept) - COUNT_W'(due);
    end
  end

  // events a cycle later
  tr_events_t events;
  tr_events_t events_r;

  always_comb begin
    events         = '0;
    events.grant   = accept;
    events.range   = take && range_bad;
    events.late    = take && !range_bad && late_bad;
    events.order   = take && !range_bad && !late_bad && order_bad;
    events.overlap = take && !range_bad && !late_bad && !order_bad && overlap_bad;
    events.gap     = !i_s_tvalid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= events;
    end
  end

  // port beat a cycle later, a beat of zeros without tvalid
  tr_beat_t beat_r;

  always_ff @(posedge i_clk) begin
    beat_r <= i_s_tvalid ? i_s_tdata : '0;
  end

  // one beat followed through the delay line, picked by i_pick
  logic                 track_r;
  logic [SINCE_W-1:0]   age_r;
  tr_beat_t             track_beat_r;
  logic [  IDX_W-1:0]   track_idx_r;
  logic                 track_out;

  assign track_out = track_r && (age_r == SINCE_W'(TR_DL_CYCLES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
      age_r   <= '0;
    end else if (!track_r) begin
      track_r <= i_pick;
      age_r   <= '0;
    end else begin
      track_r <= !track_out;
      age_r   <= age_r + 1'b1;
    end
    if (!track_r) begin
      track_beat_r <= i_s_tvalid ? i_s_tdata : '0;
      track_idx_r  <= now_r;
    end
  end

  // ready, time and the beat stream
  a_ready :
  assert property (@(posedge i_clk) o_g_tready == ready);
  a_now :
  assert property (@(posedge i_clk) !i_rst_n || (o_now == {now_r, SHIFT'(0)}));
  a_beat_valid :
  assert property (@(posedge i_clk) !i_rst_n || (o_beat_valid == (since_r != '0)));
  a_beat :
  assert property (@(posedge i_clk) !i_rst_n || (since_r == '0)
                   || ((o_beat == beat_r) && (o_beat_idx == now_r - 1'b1)));

  // one window per accepted grant, in order, with its grant, span and sequence number
  a_win_start :
  assert property (@(posedge i_clk) !i_rst_n || (o_win_start == due));
  a_win :
  assert property (@(posedge i_clk) !i_rst_n || !o_win_start || (o_win == head));

  // refusals in the specification's order
  a_events :
  assert property (@(posedge i_clk) !i_rst_n || (o_events == events_r));

  // every beat leaves the delay line TR_DL_CYCLES after the port, once and in order
  a_dl_valid :
  assert property (@(posedge i_clk) !LINE || !i_rst_n
                   || (o_dl_valid == (since_r == SINCE_W'(TR_DL_CYCLES))));
  a_dl_idx :
  assert property (@(posedge i_clk) !LINE || !i_rst_n || !o_dl_valid
                   || (o_dl_idx == now_r - IDX_W'(TR_DL_CYCLES)));
  a_dl_beat :
  assert property (@(posedge i_clk) !LINE || !i_rst_n || !track_out
                   || (o_dl_valid && (o_dl_beat == track_beat_r) && (o_dl_idx == track_idx_r)));
  a_track_beat :
  assert property (@(posedge i_clk) !i_rst_n || !track_r || (age_r != '0)
                   || (o_beat == track_beat_r));

endmodule
