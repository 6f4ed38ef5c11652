module bcr_egress
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_valid,
    input beat_t      i_data,
    input pipe_side_t i_side,

    // decisions
    input logic      i_dec_valid,
    input sync_dec_t i_dec,

    // output stream
    output logic                    o_m_tvalid,
    input  logic                    i_m_tready,
    output beat_t                   o_m_tdata,
    output logic  [TUSER_OUT_W-1:0] o_m_tuser,
    output logic                    o_m_tlast,

    // events
    output logic o_ev_dropped_beat,
    output logic o_ev_overrun_burst,
    output logic o_ev_lost_burst
);

  localparam int COUNT_W = BUF_W + 1;
  localparam int TUSER_RAW_W = $bits(tuser_out_raw_t);

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic                  bad_overrun;
    logic                  bad_trunc;
    rec_t                  rec;
    logic [SEQ_W-1:0]      seq;
    logic [SRC_W-1:0]      src;
    logic [LANE_CNT_W-1:0] lanes;
    beat_t                 data;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // buffer state
  logic   [     BUF_W-1:0] wr_ptr_r;
  logic   [     BUF_W-1:0] rd_ptr_r;
  count_t                  used_r;
  count_t                  unread_r;
  logic                    entry_last_r   [BUF_DEPTH];

  // arriving burst
  logic                    kept_any_r;
  logic                    overrun_r;
  logic                    trunc_r;
  logic   [     SRC_W-1:0] src_r;
  logic   [     SEQ_W-1:0] seq_r;

  logic                    beat_first;
  logic                    beat_last;
  count_t                  free;
  logic                    drop;
  logic                    keep;
  logic                    kept_before;
  logic                    overrun_before;
  logic                    trunc_before;
  logic                    lost;
  logic   [     SRC_W-1:0] beat_src;
  logic   [     SEQ_W-1:0] beat_seq;
  logic   [LANE_CNT_W-1:0] beat_lanes;
  entry_t                  wr_entry;

  assign beat_first = i_valid && i_side.side.first;
  assign beat_last = i_valid && i_side.side.last;
  assign free = count_t'(BUF_DEPTH) - used_r;

  // one entry is held back for last beats
  assign drop = i_valid && (i_side.side.last ? (free == '0) : (free <= count_t'(1)));
  assign keep = i_valid && !drop;

  assign kept_before = !i_side.side.first && kept_any_r;
  assign overrun_before = !i_side.side.first && overrun_r;
  assign trunc_before = !i_side.side.first && trunc_r;
  assign lost = beat_last && drop && !kept_before;

  assign beat_src = i_side.side.first ? i_side.side.src : src_r;
  assign beat_seq = i_side.side.first ? i_side.side.seq : seq_r;

  assign beat_lanes = lane_count(i_side.side.last, i_side.side.lanes);

  always_comb begin
    wr_entry.bad_overrun = overrun_before;
    wr_entry.bad_trunc   = trunc_before || i_side.side.trunc;
    wr_entry.rec         = i_side.rec;
    wr_entry.seq         = beat_seq;
    wr_entry.src         = beat_src;
    wr_entry.lanes       = beat_lanes;
    wr_entry.data        = i_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_any_r <= 1'b0;
      overrun_r  <= 1'b0;
      trunc_r    <= 1'b0;
    end else if (i_valid) begin
      kept_any_r <= kept_before || keep;
      overrun_r  <= overrun_before || drop;
      trunc_r    <= trunc_before || i_side.side.trunc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_first) begin
      src_r <= i_side.side.src;
      seq_r <= i_side.side.seq;
    end
  end

  // events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev_dropped_beat  <= 1'b0;
      o_ev_overrun_burst <= 1'b0;
      o_ev_lost_burst    <= 1'b0;
    end else begin
      o_ev_dropped_beat  <= drop;
      o_ev_overrun_burst <= beat_last && (overrun_before || drop);
      o_ev_lost_burst    <= lost;
    end
  end

  // record slots
  logic      release_slot;
  logic      head_ready;
  sync_dec_t head_dec;

  bcr_egress_slots u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (beat_first),
      .i_lost      (lost),
      .i_seq       (beat_seq),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .i_release   (release_slot),
      .o_head_ready(head_ready),
      .o_head_dec  (head_dec)
  );

  // read control
  logic      out_free;
  logic      move;
  logic      stage_free;
  logic      at_head_r;
  logic      issue;
  logic      accept;
  logic      stage_valid_r;
  logic      stage_first_r;
  logic      stage_last_r;
  sync_dec_t stage_dec_r;
  logic      out_valid_r;

  assign accept = out_valid_r && i_m_tready;
  assign out_free = !out_valid_r || i_m_tready;
  assign move = stage_valid_r && out_free;
  assign stage_free = !stage_valid_r || move;

  // the head of a burst waits for its decision
  assign issue = (unread_r != '0) && stage_free && (!at_head_r || head_ready);
  assign release_slot = issue && entry_last_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      used_r        <= '0;
      unread_r      <= '0;
      at_head_r     <= 1'b1;
      stage_valid_r <= 1'b0;
    end else begin
      if (keep) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (issue) begin
        rd_ptr_r  <= rd_ptr_r + 1'b1;
        at_head_r <= entry_last_r[rd_ptr_r];
      end
      used_r        <= used_r + count_t'(keep) - count_t'(accept);
      unread_r      <= unread_r + count_t'(keep) - count_t'(issue);
      stage_valid_r <= issue || (stage_valid_r && !move);
    end
  end

  always_ff @(posedge i_clk) begin
    if (keep) begin
      entry_last_r[wr_ptr_r] <= i_side.side.last;
    end
    if (issue) begin
      stage_first_r <= at_head_r;
      stage_last_r  <= entry_last_r[rd_ptr_r];
      stage_dec_r   <= head_dec;
    end
  end

  // output buffer
  entry_t rd_entry;

  // the read data is held by the memory while no read is issued, which lets it act as the
  // stage register during a stall
  bcr_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_we   (keep),
      .i_waddr(wr_ptr_r),
      .i_wdata(wr_entry),
      .i_re   (issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(rd_entry)
  );

  // rotation and lane mask
  function automatic sym_t negate(input sym_t value);
    return (value == sym_t'(SYM_MIN)) ? sym_t'(SYM_MAX) : -value;
  endfunction

  function automatic lanes_t rotate(input lanes_t lanes, input logic [1:0] rot);
    lanes_t result;
    for (int lane = 0; lane < LANES; lane++) begin
      cplx_t value;
      value = lanes[lane];
      unique case (rot)
        2'd0: result[lane] = value;
        2'd1: result[lane] = '{i: negate(value.q), q: value.i};
        2'd2: result[lane] = '{i: negate(value.i), q: negate(value.q)};
        2'd3: result[lane] = '{i: value.q, q: negate(value.i)};
      endcase
    end
    return result;
  endfunction

  beat_t rd_masked;

  assign rd_masked = mask_lanes(rd_entry.data, rd_entry.lanes);

  tuser_out_raw_t out_user;

  always_comb begin
    out_user       = '0;
    out_user.src   = rd_entry.src;
    out_user.seq   = rd_entry.seq;
    out_user.first = stage_first_r;
    out_user.lanes = rd_entry.lanes;
    if (stage_last_r) begin
      out_user.rec.res         = rd_entry.rec.res;
      out_user.rec.slips       = rd_entry.rec.slips;
      out_user.rec.found_x     = stage_dec_r.found_x;
      out_user.rec.rot_x       = stage_dec_r.rot_x;
      out_user.rec.found_y     = stage_dec_r.found_y;
      out_user.rec.rot_y       = stage_dec_r.rot_y;
      out_user.rec.bad_trunc   = rd_entry.bad_trunc;
      out_user.rec.bad_overrun = rd_entry.bad_overrun;
      out_user.rec.bad         = rd_entry.bad_trunc || rd_entry.bad_overrun;
    end
  end

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= move || (out_valid_r && !i_m_tready);
    end
  end

  // tvalid is gated so that it is low in the first cycle of a reset as well
  assign o_m_tvalid = out_valid_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_m_tuser <= '0;
      o_m_tlast <= 1'b0;
    end else if (move) begin
      o_m_tuser <= TUSER_OUT_W'(out_user);
      o_m_tlast <= stage_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      o_m_tdata.x <= rotate(rd_masked.x, stage_dec_r.rot_x);
      o_m_tdata.y <= rotate(rd_masked.y, stage_dec_r.rot_y);
    end
  end

  // checks
  logic in_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r <= 1'b0;
    end else if (i_valid) begin
      in_burst_r <= !i_side.side.last;
    end
  end

  tuser_out_raw_t             user_seen;
  logic                       out_in_burst_r;
  logic           [SEQ_W-1:0] out_seq_r;
  logic           [SRC_W-1:0] out_src_r;

  assign user_seen = o_m_tuser[TUSER_RAW_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_burst_r <= 1'b0;
    end else if (accept) begin
      out_in_burst_r <= !o_m_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      out_seq_r <= user_seen.seq;
      out_src_r <= user_seen.src;
    end
  end

  initial begin
    assert (TUSER_OUT_W >= TUSER_RAW_W)
    else $error("bcr_egress: tuser too narrow");
    assert (BUF_DEPTH >= BUF_NEED && REC_SLOTS >= BUF_DEPTH + 2)
    else $error("bcr_egress: buffer or slots too small");
  end

  property p_framing;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_side.side.first == !in_burst_r);
  endproperty

  property p_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_m_tvalid && !i_m_tready) |=> o_m_tvalid;
  endproperty

  property p_data_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_m_tvalid && !i_m_tready) |=> $stable(
        {o_m_tdata, o_m_tuser, o_m_tlast}
    );
  endproperty

  property p_buffer_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) keep |-> (used_r < count_t'(BUF_DEPTH));
  endproperty

  property p_buffer_counts;
    @(posedge i_clk) disable iff (!i_rst_n) (unread_r <= used_r) && (used_r <= count_t'(BUF_DEPTH));
  endproperty

  property p_reserved_entry;
    @(posedge i_clk) disable iff (!i_rst_n) (keep && !i_side.side.last) |-> (free >= count_t'(2));
  endproperty

  property p_last_kept;
    @(posedge i_clk) disable iff (!i_rst_n) (beat_last && kept_before) |-> keep;
  endproperty

  property p_no_read_of_write;
    @(posedge i_clk) disable iff (!i_rst_n) (keep && issue) |-> (wr_ptr_r != rd_ptr_r);
  endproperty

  property p_head_decided;
    @(posedge i_clk) disable iff (!i_rst_n) (issue && at_head_r) |-> head_ready;
  endproperty

  property p_stage_seq;
    @(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> (rd_entry.seq == stage_dec_r.seq);
  endproperty

  property p_decision_rotation;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_dec_valid |-> ((i_dec.found_x || i_dec.rot_x == '0)
            && (i_dec.found_y || i_dec.rot_y == '0));
  endproperty

  property p_tlast_delivered;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid |-> (user_seen.first == !out_in_burst_r);
  endproperty

  property p_burst_tag;
    @(posedge i_clk) disable iff (!i_rst_n)
        (o_m_tvalid && out_in_burst_r)
            |-> ((user_seen.seq == out_seq_r) && (user_seen.src == out_src_r));
  endproperty

  property p_full_lanes;
    @(posedge i_clk) disable iff (!i_rst_n)
        (o_m_tvalid && !o_m_tlast) |-> (int'(user_seen.lanes) == LANES);
  endproperty

  property p_record_off_last;
    @(posedge i_clk) disable iff (!i_rst_n) (o_m_tvalid && !o_m_tlast) |-> (user_seen.rec == '0);
  endproperty

  property p_reserved_bits;
    @(posedge i_clk) disable iff (!i_rst_n) o_m_tvalid |-> ((o_m_tuser >> TUSER_RAW_W) == '0);
  endproperty

  a_framing :
  assert property (p_framing);
  a_valid_held :
  assert property (p_valid_held);
  a_data_held :
  assert property (p_data_held);
  a_buffer_overflow :
  assert property (p_buffer_overflow);
  a_buffer_counts :
  assert property (p_buffer_counts);
  a_reserved_entry :
  assert property (p_reserved_entry);
  a_last_kept :
  assert property (p_last_kept);
  a_no_read_of_write :
  assert property (p_no_read_of_write);
  a_head_decided :
  assert property (p_head_decided);
  a_stage_seq :
  assert property (p_stage_seq);
  a_decision_rotation :
  assert property (p_decision_rotation);
  a_tlast_delivered :
  assert property (p_tlast_delivered);
  a_burst_tag :
  assert property (p_burst_tag);
  a_full_lanes :
  assert property (p_full_lanes);
  a_record_off_last :
  assert property (p_record_off_last);
  a_reserved_bits :
  assert property (p_reserved_bits);

endmodule
