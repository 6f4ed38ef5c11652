module bcr_regs
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // configuration
    output cfg_t o_cfg,

    // source table access
    output logic                o_tbl_req,
    output tbl_req_t            o_tbl,
    input  logic                i_tbl_ack,
    input  logic     [    31:0] i_tbl_rdata,
    output logic                o_tbl_clear,
    input  logic     [SRCS-1:0] i_tbl_valid,

    // statistics
    input  events_t i_events,
    output logic    o_irq
);

  localparam logic [31:0] ID_VALUE = {24'h42_4352, 4'd1, 4'd0};
  localparam int STATUS_W = 8;
  localparam int COUNTERS = 13;
  localparam int WORD_ADDR_W = 10;
  localparam int TBL_WORDS = SRCS / 32;

  // word addresses
  localparam logic [WORD_ADDR_W-1:0] A_ID = 10'h000;
  localparam logic [WORD_ADDR_W-1:0] A_CTRL = 10'h001;
  localparam logic [WORD_ADDR_W-1:0] A_EST_CFG = 10'h002;
  localparam logic [WORD_ADDR_W-1:0] A_QUAL_THR = 10'h003;
  localparam logic [WORD_ADDR_W-1:0] A_CPE_CFG = 10'h004;
  localparam logic [WORD_ADDR_W-1:0] A_SYNC_CFG = 10'h005;
  localparam logic [WORD_ADDR_W-1:0] A_STATUS = 10'h006;
  localparam logic [WORD_ADDR_W-1:0] A_IRQ_EN = 10'h007;
  localparam logic [WORD_ADDR_W-1:0] A_SYNC_WORD = 10'h008;
  localparam logic [WORD_ADDR_W-1:0] A_COUNTER = 10'h010;
  localparam logic [WORD_ADDR_W-1:0] A_TBL_VALID = 10'h020;
  localparam logic [WORD_ADDR_W-1:0] A_TABLE = 10'h100;
  localparam logic [WORD_ADDR_W-1:0] A_SYNC_WORD_END = A_SYNC_WORD + 10'd4;
  localparam logic [WORD_ADDR_W-1:0] A_COUNTER_END = A_COUNTER + WORD_ADDR_W'(COUNTERS);
  localparam logic [WORD_ADDR_W-1:0] A_TBL_VALID_END = A_TBL_VALID + WORD_ADDR_W'(TBL_WORDS);
  localparam logic [WORD_ADDR_W-1:0] A_TABLE_END = A_TABLE + WORD_ADDR_W'(SRCS);

  // counter indices
  localparam int C_BURSTS_IN = 0;
  localparam int C_ESTIMATED = 1;
  localparam int C_FB_QUALITY = 2;
  localparam int C_FB_SHORT = 3;
  localparam int C_FB_BUSY = 4;
  localparam int C_NO_STORED = 5;
  localparam int C_SYNC_ABSENT = 6;
  localparam int C_SLIPS = 7;
  localparam int C_OVERRUN = 8;
  localparam int C_DROPPED = 9;
  localparam int C_LOST = 10;
  localparam int C_FRAMING = 11;
  localparam int C_TRUNCATED = 12;

  // status bits
  localparam int S_FRAMING = 0;
  localparam int S_TRUNCATED = 1;
  localparam int S_OVERRUN = 2;
  localparam int S_LOST = 3;
  localparam int S_FALLBACK = 4;
  localparam int S_SYNC_ABSENT = 5;
  localparam int S_SLIP = 6;
  localparam int S_SEQ_ERR = 7;

  // field masks
  localparam logic [31:0] CTRL_MASK = 32'h0000_0003;
  localparam logic [31:0] EST_CFG_MASK = 32'h007f_07ff;
  localparam logic [31:0] QUAL_THR_MASK = 32'h0000_ffff;
  localparam logic [31:0] CPE_CFG_MASK = 32'h0000_001f;
  localparam logic [31:0] SYNC_CFG_MASK = 32'h0000_ff0f;
  localparam logic [31:0] STATUS_MASK = 32'h0000_00ff;

  logic [N_W-1:0] n_r;
  logic [M_W-1:0] m_r;
  logic [THR_W-1:0] thr_r;
  logic [L_W-1:0] cpe_l_r;
  logic [S_W-1:0] sync_off_r;
  logic [SYNC_THR_W-1:0] sync_thr_r;
  logic [31:0] sync_stage_r[4];
  logic [SYNC_WORD_W-1:0] sync_word_r;
  logic [STATUS_W-1:0] status_r;
  logic [STATUS_W-1:0] irq_en_r;
  logic [31:0] counter_r[COUNTERS];
  logic [31:0] counter_inc[COUNTERS];

  // decode
  logic access;
  logic write;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic full_strobe;
  logic [31:0] wdata;
  logic done;
  logic error;
  logic [31:0] rdata;
  logic is_table;
  logic is_counter;
  logic is_tbl_valid;
  logic is_sync_word;
  logic [1:0] sync_index;
  logic [3:0] counter_index;
  logic [2:0] tbl_word_index;
  logic strobe_bad;
  logic mapped;
  logic writable;
  logic value_ok;
  logic write_error;
  logic read_error;
  logic reg_done;
  logic reg_write;
  logic tbl_access;

  logic [N_W-1:0] wr_n;
  logic [10:0] wr_n_field;
  logic [6:0] wr_m_field;
  logic [4:0] wr_l_field;

  // request of the access phase, loaded in the setup phase
  logic pending_r;
  logic pending_next;
  logic capture;
  logic tbl_req_r;
  logic tbl_clear_r;
  logic [WORD_ADDR_W-1:0] setup_word;
  logic setup_strobe_bad;
  logic setup_table;
  logic setup_clear;

  assign setup_word = i_paddr[WORD_ADDR_W+1:2];
  assign setup_strobe_bad = i_pwrite && (i_pstrb != 4'hf);
  assign setup_table = (setup_word >= A_TABLE) && (setup_word < A_TABLE_END) && !setup_strobe_bad;
  assign setup_clear = i_pwrite && !setup_strobe_bad && (setup_word == A_CTRL)
      && ((i_pwdata & ~CTRL_MASK) == '0) && i_pwdata[1];

  assign capture = i_psel && (!i_penable || !pending_r);
  assign pending_next = i_psel && !(i_penable && o_pready);

  // These registers follow the bus and have no reset, so that an access held across a reset
  // completes in the first cycle after it. A table request held across a reset also reaches
  // bcr_solve during the reset, where a write can land only in an entry whose valid bit the
  // reset clears.
  always_ff @(posedge i_clk) begin
    pending_r   <= pending_next;
    tbl_req_r   <= pending_next && (capture ? setup_table : tbl_req_r);
    tbl_clear_r <= pending_next && (capture ? setup_clear : tbl_clear_r);
    if (capture) begin
      write       <= i_pwrite;
      word_addr   <= setup_word;
      full_strobe <= i_pstrb == 4'hf;
      wdata       <= i_pwdata;
    end
  end

  assign access = pending_r;

  // response
  assign o_pready = i_rst_n && access && done;
  assign o_pslverr = o_pready && error;
  assign o_prdata = rdata;

  assign is_table = (word_addr >= A_TABLE) && (word_addr < A_TABLE_END);
  assign is_counter = (word_addr >= A_COUNTER) && (word_addr < A_COUNTER_END);
  assign is_tbl_valid = (word_addr >= A_TBL_VALID) && (word_addr < A_TBL_VALID_END);
  assign is_sync_word = (word_addr >= A_SYNC_WORD) && (word_addr < A_SYNC_WORD_END);
  assign sync_index = word_addr[1:0];
  assign counter_index = word_addr[3:0];
  assign tbl_word_index = word_addr[2:0];
  assign strobe_bad = write && !full_strobe;

  assign wr_n_field = wdata[10:0];
  assign wr_m_field = wdata[22:16];
  assign wr_l_field = wdata[4:0];
  assign wr_n = N_W'(wr_n_field);

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    value_ok = 1'b1;
    if (is_table || is_sync_word) begin
      writable = 1'b1;
    end else if (is_counter || is_tbl_valid) begin
      writable = 1'b0;
    end else begin
      case (word_addr)
        A_ID: begin
          writable = 1'b0;
        end
        A_CTRL: begin
          writable = 1'b1;
          value_ok = (wdata & ~CTRL_MASK) == '0;
        end
        A_EST_CFG: begin
          writable = 1'b1;
          value_ok = ((wdata & ~EST_CFG_MASK) == '0)
                && (wr_n_field[5:0] == '0)
                && (int'(wr_n_field) >= N_MIN)
                && (int'(wr_n_field) <= N_MAX)
                && (int'(wr_m_field) >= 1)
                && (int'(wr_m_field) <= M_MAX);
        end
        A_QUAL_THR: begin
          writable = 1'b1;
          value_ok = (wdata & ~QUAL_THR_MASK) == '0;
        end
        A_CPE_CFG: begin
          writable = 1'b1;
          value_ok = ((wdata & ~CPE_CFG_MASK) == '0)
                && (int'(wr_l_field) >= L_MIN)
                && (int'(wr_l_field) <= L_MAX);
        end
        A_SYNC_CFG: begin
          writable = 1'b1;
          value_ok = (wdata & ~SYNC_CFG_MASK) == '0;
        end
        A_STATUS, A_IRQ_EN: begin
          writable = 1'b1;
          value_ok = (wdata & ~STATUS_MASK) == '0;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  assign write_error = write && (!mapped || !writable || strobe_bad || !value_ok);
  assign read_error = !write && !mapped;
  assign error = write_error || read_error;

  // table access waits for the port
  assign tbl_access = tbl_req_r;
  assign o_tbl_req = tbl_req_r;
  assign o_tbl.we = write;
  assign o_tbl.idx = SRC_W'(word_addr - A_TABLE);
  assign o_tbl.wdata = wdata;

  assign reg_done = access && !tbl_access;
  assign reg_write = reg_done && write && !write_error;
  assign done = !tbl_access || i_tbl_ack;

  // counter read, over the counters alone
  logic [31:0] counter_rdata;

  always_comb begin
    counter_rdata = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (counter_index == 4'(index)) begin
        counter_rdata = counter_r[index];
      end
    end
  end

  // read mux
  always_comb begin
    rdata = '0;
    if (is_table) begin
      rdata = i_tbl_rdata;
    end else if (is_counter) begin
      rdata = counter_rdata;
    end else if (is_tbl_valid) begin
      rdata = i_tbl_valid[32*tbl_word_index+:32];
    end else if (is_sync_word) begin
      rdata = sync_stage_r[sync_index];
    end else begin
      case (word_addr)
        A_ID: rdata = ID_VALUE;
        A_EST_CFG: rdata = {9'd0, 7'(m_r), 5'd0, 11'(n_r)};
        A_QUAL_THR: rdata = {16'd0, thr_r};
        A_CPE_CFG: rdata = {27'd0, cpe_l_r};
        A_SYNC_CFG: rdata = {16'd0, sync_thr_r, 4'd0, sync_off_r};
        A_STATUS: rdata = {24'd0, status_r};
        A_IRQ_EN: rdata = {24'd0, irq_en_r};
        default: rdata = '0;
      endcase
    end
    if (!write && !mapped) begin
      rdata = '0;
    end
  end

  // configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_r <= N_W'(N_RESET);
      m_r <= M_W'(M_RESET);
      thr_r <= THR_W'(THR_RESET);
      cpe_l_r <= L_W'(L_RESET);
      sync_off_r <= '0;
      sync_thr_r <= SYNC_THR_W'(SYNC_THR_RESET);
      irq_en_r <= '0;
    end else if (reg_write) begin
      case (word_addr)
        A_EST_CFG: begin
          n_r <= wr_n;
          m_r <= M_W'(wr_m_field);
        end
        A_QUAL_THR: begin
          thr_r <= wdata[THR_W-1:0];
        end
        A_CPE_CFG: begin
          cpe_l_r <= wr_l_field;
        end
        A_SYNC_CFG: begin
          sync_off_r <= wdata[3:0];
          sync_thr_r <= wdata[15:8];
        end
        A_IRQ_EN: begin
          irq_en_r <= wdata[STATUS_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // staged sync word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < 4; word++) begin
        sync_stage_r[word] <= '0;
      end
      sync_word_r <= '0;
    end else if (reg_write && is_sync_word) begin
      sync_stage_r[sync_index] <= wdata;
      if (sync_index == 2'd3) begin
        sync_word_r <= {wdata, sync_stage_r[2], sync_stage_r[1], sync_stage_r[0]};
      end
    end
  end

  // commands
  logic clear_counters;

  assign clear_counters = reg_write && (word_addr == A_CTRL) && wdata[0];
  assign o_tbl_clear = tbl_clear_r;

  // counter increments
  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      counter_inc[index] = '0;
    end
    counter_inc[C_BURSTS_IN] = 32'(i_events.burst_in);
    counter_inc[C_ESTIMATED] = 32'(i_events.estimated);
    counter_inc[C_FB_QUALITY] = 32'(i_events.fb_quality);
    counter_inc[C_FB_SHORT] = 32'(i_events.fb_short);
    counter_inc[C_FB_BUSY] = 32'(i_events.fb_busy);
    counter_inc[C_NO_STORED] = 32'(i_events.no_stored);
    counter_inc[C_SYNC_ABSENT] = 32'(i_events.sync_absent[0]) + 32'(i_events.sync_absent[1]);
    counter_inc[C_SLIPS] = i_events.slips_valid ? 32'(i_events.slips) : '0;
    counter_inc[C_OVERRUN] = 32'(i_events.overrun_burst);
    counter_inc[C_DROPPED] = 32'(i_events.dropped_beat);
    counter_inc[C_LOST] = 32'(i_events.lost_burst);
    counter_inc[C_FRAMING] = 32'(i_events.framing_err);
    counter_inc[C_TRUNCATED] = 32'(i_events.truncated);
  end

  // saturating counters, a clear wins over an event in the same cycle
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [32:0] sum;

    assign sum = {1'b0, counter_r[index]} + {1'b0, counter_inc[index]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear_counters) begin
        counter_r[index] <= '0;
      end else if (sum[32]) begin
        counter_r[index] <= '1;
      end else begin
        counter_r[index] <= sum[31:0];
      end
    end
  end

  // sticky status, a new event wins over a clear in the same cycle
  logic [STATUS_W-1:0] status_set;
  logic [STATUS_W-1:0] status_clear;

  always_comb begin
    status_set = '0;
    status_set[S_FRAMING] = i_events.framing_err;
    status_set[S_TRUNCATED] = i_events.truncated;
    status_set[S_OVERRUN] = i_events.dropped_beat;
    status_set[S_LOST] = i_events.lost_burst;
    status_set[S_FALLBACK] = i_events.fb_quality || i_events.fb_short || i_events.fb_busy;
    status_set[S_SYNC_ABSENT] = |i_events.sync_absent;
    status_set[S_SLIP] = i_events.slips_valid && (i_events.slips != '0);
    status_set[S_SEQ_ERR] = i_events.seq_err;
  end

  assign status_clear = (reg_write && (word_addr == A_STATUS)) ? wdata[STATUS_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= (status_r & ~status_clear) | status_set;
    end
  end

  assign o_irq = |(status_r & irq_en_r);

  // configuration out
  assign o_cfg.est.n = n_r;
  assign o_cfg.est.m = m_r;
  assign o_cfg.est.thr = thr_r;
  assign o_cfg.cpe_l = cpe_l_r;
  assign o_cfg.sync_off = sync_off_r;
  assign o_cfg.sync_thr = sync_thr_r;
  assign o_cfg.sync_word = sync_word_r;

  logic unused_ok;
  assign unused_ok = &{1'b0, i_pprot, i_paddr[1:0]};

  // checks
  property p_access_after_setup;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable;
  endproperty

  property p_pready_in_access;
    @(posedge i_clk) o_pready |-> i_rst_n && i_psel && i_penable;
  endproperty

  property p_pslverr_with_pready;
    @(posedge i_clk) o_pslverr |-> o_pready;
  endproperty

  property p_enable_with_select;
    @(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel;
  endproperty

  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
        {i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot}
    );
  endproperty

  property p_enable_ends;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !i_penable;
  endproperty

  property p_request_captured;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable |-> access && (write == i_pwrite) && (word_addr == setup_word)
        && (wdata == i_pwdata) && (full_strobe == (i_pstrb == 4'hf));
  endproperty

  property p_tbl_req_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_req && !i_tbl_ack |=> o_tbl_req && $stable(
        o_tbl
    );
  endproperty

  // A one-cycle reset drops the request while the acknowledge of the cycle before is still
  // out, and disable iff reads the reset after the edge has released it, so the check takes
  // the sampled i_rst_n as well.
  property p_ack_needs_req;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_tbl_ack |-> o_tbl_req;
  endproperty

  property p_config_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    (int'(n_r) >= N_MIN) && (int'(n_r) <= N_MAX) && (n_r[5:0] == '0)
        && (int'(m_r) >= 1) && (int'(m_r) <= M_MAX)
        && (int'(cpe_l_r) >= L_MIN) && (int'(cpe_l_r) <= L_MAX);
  endproperty

  a_access_after_setup :
  assert property (p_access_after_setup);
  a_pready_in_access :
  assert property (p_pready_in_access);
  a_pslverr_with_pready :
  assert property (p_pslverr_with_pready);
  a_enable_with_select :
  assert property (p_enable_with_select);
  a_request_held :
  assert property (p_request_held);
  a_enable_ends :
  assert property (p_enable_ends);
  a_request_captured :
  assert property (p_request_captured);
  a_tbl_req_held :
  assert property (p_tbl_req_held);
  a_ack_needs_req :
  assert property (p_ack_needs_req);
  a_config_legal :
  assert property (p_config_legal);

endmodule
