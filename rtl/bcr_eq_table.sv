module bcr_eq_table
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [EQ_TS_W-1:0] i_now,

    // bursts and their jobs
    input logic                i_desc_valid,
    input eq_desc_t            i_desc,
    input logic                i_train_valid,
    input eq_train_t           i_train,
    input logic                i_job_valid,
    input logic [EQ_SEQ_W-1:0] i_job_seq,

    // solved sets
    input logic       i_res_valid,
    input eq_result_t i_res,

    // set to the filter
    output logic       o_set_valid,
    output tap_set_t   o_set,
    output eq_record_t o_set_rec,

    // apb side
    input  logic        i_tbl_req_valid,
    input  eq_tbl_req_t i_tbl_req,
    output logic        o_tbl_ack,
    output eq_tbl_rsp_t o_tbl_rsp,

    // events
    output logic o_ev_solved,
    output logic o_ev_fb_quality,
    output logic o_ev_fb_short,
    output logic o_ev_fb_busy,
    output logic o_ev_fb_identity,
    output logic o_ev_seq_err
);

  localparam int Q_PTR_W = $clog2(EQ_QUEUE_DEPTH);
  localparam int BUF_IDX_W = (SET_BUF > 1) ? $clog2(SET_BUF) : 1;

  typedef struct packed {
    logic [EQ_TS_W-1:0]  t_first;
    logic                admitted;
    logic [SRC_W-1:0]    src;
    logic [EQ_SEQ_W-1:0] seq;
  } entry_t;

  // descriptor queue, the entry of a burst is the low bits of its sequence number
  logic [Q_PTR_W:0] wr_r;
  logic [Q_PTR_W:0] rd_r;
  logic read_pending_r;
  logic head_valid_r;
  entry_t head_r;
  entry_t push_entry;
  entry_t ram_entry;
  logic queue_read;
  logic pop_r;

  assign push_entry = '{
          t_first: i_desc.t_first,
          admitted: i_desc.admitted,
          src: i_desc.src,
          seq: i_desc.seq
      };

  // A read goes out in the cycle of the pop, so the next head is in place two cycles later,
  // one cycle before the earliest next pop is decided.
  assign queue_read = (wr_r != rd_r) && !read_pending_r && (!head_valid_r || pop_r);

  bcr_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(EQ_QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_we   (i_desc_valid),
      .i_waddr(wr_r[Q_PTR_W-1:0]),
      .i_wdata(push_entry),
      .i_re   (queue_read),
      .i_raddr(rd_r[Q_PTR_W-1:0]),
      .o_rdata(ram_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
      read_pending_r <= 1'b0;
      head_valid_r <= 1'b0;
      pop_r <= 1'b0;
    end else begin
      if (i_desc_valid) begin
        wr_r <= wr_r + 1'b1;
      end
      if (queue_read) begin
        rd_r <= rd_r + 1'b1;
      end
      read_pending_r <= queue_read;
      if (read_pending_r) begin
        head_valid_r <= 1'b1;
      end else if (pop_r) begin
        head_valid_r <= 1'b0;
      end
      pop_r <= head_valid_r && !pop_r && !read_pending_r
          && (EQ_TS_W'(i_now - head_r.t_first + 1'b1) == EQ_TS_W'(EQ_DELAY_LIMIT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      head_r <= ram_entry;
    end
  end

  // outcome of each queued burst
  logic [EQ_QUEUE_DEPTH-1:0] short_r;
  logic [EQ_QUEUE_DEPTH-1:0] ran_r;
  logic [Q_PTR_W-1:0] head_idx;

  assign head_idx = head_r.seq[Q_PTR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_desc_valid) begin
      short_r[i_desc.seq[Q_PTR_W-1:0]] <= 1'b0;
      ran_r[i_desc.seq[Q_PTR_W-1:0]]   <= 1'b0;
    end
    if (i_train_valid && (i_train.short_train || i_train.short_len)) begin
      short_r[i_train.seq[Q_PTR_W-1:0]] <= 1'b1;
    end
    if (i_job_valid) begin
      ran_r[i_job_seq[Q_PTR_W-1:0]] <= 1'b1;
    end
  end

  // Buffer of solved sets, found by sequence number, because a job can overtake an older one
  // that is still training.
  eq_result_t buf_r[SET_BUF];
  logic [SET_BUF-1:0] buf_valid_r;
  logic [SET_BUF-1:0] buf_hit;
  logic [BUF_IDX_W-1:0] buf_free_idx;
  logic [BUF_IDX_W-1:0] buf_hit_idx;
  logic [BUF_IDX_W-1:0] buf_pop_idx_r;
  logic buf_full;
  logic buf_pop;

  always_comb begin
    buf_free_idx = '0;
    buf_hit_idx = '0;
    buf_full = 1'b1;
    for (int entry = SET_BUF - 1; entry >= 0; entry--) begin
      buf_hit[entry] = buf_valid_r[entry] && (buf_r[entry].seq == head_r.seq);
      if (!buf_valid_r[entry] || (buf_pop && (int'(buf_pop_idx_r) == entry))) begin
        buf_free_idx = BUF_IDX_W'(entry);
        buf_full = 1'b0;
      end
      if (buf_hit[entry]) begin
        buf_hit_idx = BUF_IDX_W'(entry);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_valid_r <= '0;
    end else begin
      for (int entry = 0; entry < SET_BUF; entry++) begin
        if (buf_pop && (int'(buf_pop_idx_r) == entry)) begin
          buf_valid_r[entry] <= 1'b0;
        end
        if (i_res_valid && (int'(buf_free_idx) == entry)) begin
          buf_valid_r[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      buf_r[buf_free_idx] <= i_res;
    end
  end

  // choice of set, in the cycle of the pop
  logic [SRCS-1:0] valid_r;
  logic head_short;
  logic head_ran;
  logic buf_match;
  logic job_ok;
  logic reliable;
  logic seq_err;
  set_kind_e kind;
  fb_reason_e reason;
  logic hw_write;
  logic hw_read;

  assign head_short = short_r[head_idx];
  assign head_ran = ran_r[head_idx];
  assign buf_match = buf_hit != '0;
  assign job_ok = head_ran && buf_match;
  assign reliable = head_r.admitted && job_ok && !head_short && buf_r[buf_hit_idx].reliable;
  assign seq_err = head_ran != buf_match;

  always_comb begin
    if (reliable) begin
      kind = SET_NEW;
    end else if (valid_r[head_r.src]) begin
      kind = SET_STORED;
    end else begin
      kind = SET_IDENTITY;
    end
    if (head_short) begin
      reason = FB_SHORT;
    end else if (!job_ok) begin
      reason = FB_BUSY;
    end else if (!reliable) begin
      reason = FB_QUALITY;
    end else begin
      reason = FB_NONE;
    end
  end

  assign hw_write = pop_r && (kind == SET_NEW);
  assign hw_read = pop_r && (kind == SET_STORED);

  // tap table, hardware first
  logic apb_go;
  logic apb_ack_r;
  logic apb_hit_r;
  logic apb_valid_r;
  logic apb_write;
  logic apb_read;
  logic ram_en;
  logic ram_we;
  logic [SRC_W-1:0] ram_addr;
  tap_set_t ram_wdata;
  tap_set_t ram_rdata;

  assign apb_go = i_tbl_req_valid && !apb_ack_r && !hw_write && !hw_read;
  assign apb_write = apb_go && (i_tbl_req.op == TBL_WRITE);
  assign apb_read = apb_go && (i_tbl_req.op == TBL_READ) && valid_r[i_tbl_req.idx];

  assign ram_en = hw_write || hw_read || apb_write || apb_read;
  assign ram_we = hw_write || apb_write;
  assign ram_addr = (hw_write || hw_read) ? head_r.src : i_tbl_req.idx;
  assign ram_wdata = hw_write ? buf_r[buf_hit_idx].taps : i_tbl_req.set;

  bcr_ram_1p #(
      .WIDTH(SET_W),
      .DEPTH(SRCS)
  ) u_table (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (ram_we) begin
      valid_r[ram_addr] <= 1'b1;
    end else if (apb_go && (i_tbl_req.op == TBL_INVAL)) begin
      valid_r[i_tbl_req.idx] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_ack_r <= 1'b0;
      apb_hit_r <= 1'b0;
      apb_valid_r <= 1'b0;
    end else begin
      apb_ack_r <= apb_go;
      apb_hit_r <= apb_read;
      if (apb_go) begin
        case (i_tbl_req.op)
          TBL_WRITE: apb_valid_r <= 1'b1;
          TBL_INVAL: apb_valid_r <= 1'b0;
          default:   apb_valid_r <= valid_r[i_tbl_req.idx];
        endcase
      end
    end
  end

  assign o_tbl_ack = apb_ack_r;
  assign o_tbl_rsp.set = apb_hit_r ? ram_rdata : identity_set();
  assign o_tbl_rsp.valid = apb_valid_r;

  // decision, then the set from the buffer, the table or the identity
  logic dec_valid_r;
  set_kind_e dec_kind_r;
  logic dec_job_ok_r;
  eq_record_t dec_rec_r;
  logic dec_seq_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= pop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_r) begin
      dec_kind_r <= kind;
      dec_job_ok_r <= job_ok;
      buf_pop_idx_r <= buf_hit_idx;
      dec_seq_err_r <= seq_err;
      dec_rec_r.seq <= head_r.seq;
      dec_rec_r.src <= head_r.src;
      dec_rec_r.reason <= reason;
      dec_rec_r.kind <= kind;
      dec_rec_r.quality <= job_ok ? buf_r[buf_hit_idx].quality : '0;
      dec_rec_r.step <= job_ok ? buf_r[buf_hit_idx].step : '0;
    end
  end

  assign buf_pop = dec_valid_r && dec_job_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_set_valid <= 1'b0;
      o_ev_solved <= 1'b0;
      o_ev_fb_quality <= 1'b0;
      o_ev_fb_short <= 1'b0;
      o_ev_fb_busy <= 1'b0;
      o_ev_fb_identity <= 1'b0;
      o_ev_seq_err <= 1'b0;
    end else begin
      o_set_valid <= dec_valid_r;
      o_ev_solved <= dec_valid_r && (dec_kind_r == SET_NEW);
      o_ev_fb_quality <= dec_valid_r && (dec_rec_r.reason == FB_QUALITY);
      o_ev_fb_short <= dec_valid_r && (dec_rec_r.reason == FB_SHORT);
      o_ev_fb_busy <= dec_valid_r && (dec_rec_r.reason == FB_BUSY);
      o_ev_fb_identity <= dec_valid_r && (dec_kind_r == SET_IDENTITY);
      o_ev_seq_err <= dec_valid_r && dec_seq_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_valid_r) begin
      o_set_rec <= dec_rec_r;
      case (dec_kind_r)
        SET_NEW:    o_set <= buf_r[buf_pop_idx_r].taps;
        SET_STORED: o_set <= ram_rdata;
        default:    o_set <= identity_set();
      endcase
    end
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, i_desc.cfg, i_desc.slot, i_train.slot, i_job_seq};

  // checks
  if (DEC_LEAD - SET_LEAD != 2) begin : g_bad_lead
    $error("bcr_eq_table: the set leaves two cycles after the choice");
  end

  logic [EQ_SEQ_W-1:0] pop_seq_r;
  logic [EQ_TS_W-1:0] head_age;

  assign head_age = i_now - head_r.t_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_seq_r <= '0;
    end else if (pop_r) begin
      pop_seq_r <= head_r.seq + 1'b1;
    end
  end

  // the head keeps its outcome bits, so it counts against the depth
  property p_queue_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid |-> int'((Q_PTR_W + 1)'(wr_r - rd_r)) + int'(head_valid_r) + int'(read_pending_r)
        < EQ_QUEUE_DEPTH;
  endproperty

  property p_queue_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) pop_r |-> head_valid_r;
  endproperty

  property p_push_index;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid |-> i_desc.seq[Q_PTR_W-1:0] == wr_r[Q_PTR_W-1:0];
  endproperty

  property p_pop_order;
    @(posedge i_clk) disable iff (!i_rst_n) pop_r |-> head_r.seq == pop_seq_r;
  endproperty

  // a burst leaves the queue at its own cycle, never later
  property p_pop_in_time;
    @(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && !pop_r |-> int'(head_age) < EQ_DELAY_LIMIT;
  endproperty

  property p_buffer_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> !buf_full;
  endproperty

  property p_buffer_one_hit;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(buf_hit);
  endproperty

  property p_table_one_user;
    @(posedge i_clk) disable iff (!i_rst_n) !((hw_write || hw_read) && (apb_write || apb_read));
  endproperty

  property p_table_read_valid;
    @(posedge i_clk) disable iff (!i_rst_n) ram_en && !ram_we |-> valid_r[ram_addr];
  endproperty

  // A one-cycle reset drops the request while the acknowledge of the cycle before is still
  // out, and disable iff reads the reset after the edge has released it, so the check takes
  // the sampled i_rst_n as well.
  property p_ack_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_tbl_ack |-> i_tbl_req_valid;
  endproperty

  property p_set_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) o_set_valid |=> !o_set_valid [* 2];
  endproperty

  property p_no_seq_err;
    @(posedge i_clk) disable iff (!i_rst_n) pop_r |-> !seq_err;
  endproperty

  a_queue_overflow :
  assert property (p_queue_overflow);
  a_queue_underflow :
  assert property (p_queue_underflow);
  a_push_index :
  assert property (p_push_index);
  a_pop_order :
  assert property (p_pop_order);
  a_pop_in_time :
  assert property (p_pop_in_time);
  a_buffer_overflow :
  assert property (p_buffer_overflow);
  a_buffer_one_hit :
  assert property (p_buffer_one_hit);
  a_table_one_user :
  assert property (p_table_one_user);
  a_table_read_valid :
  assert property (p_table_read_valid);
  a_ack_held :
  assert property (p_ack_held);
  a_set_spacing :
  assert property (p_set_spacing);
  a_no_seq_err :
  assert property (p_no_seq_err);

endmodule
