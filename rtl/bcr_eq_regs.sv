module bcr_eq_regs
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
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

    // configuration and training memory
    output eq_cfg_t o_cfg,
    output bank_t   o_bank0,
    output bank_t   o_bank1,

    // tap table access
    output logic        o_tbl_req_valid,
    output eq_tbl_req_t o_tbl_req,
    input  logic        i_tbl_ack,
    input  eq_tbl_rsp_t i_tbl_rsp,

    // statistics
    input  eq_events_t i_events,
    output logic       o_irq
);

  localparam logic [31:0] ID_VALUE = 32'h4245_0100;
  localparam logic [31:0] PARAMS_VALUE = {8'(EQ_M_MAX), 8'(T_MAX / 64), 8'(NTAPS), 8'(LANES)};
  localparam int STATUS_W = 7;
  localparam int COUNTERS = 8;
  localparam int WORD_ADDR_W = 10;
  localparam int TRAIN_IDX_W = $clog2(TRAIN_WORDS);
  localparam int WIN_IDX_W = $clog2(TAP_WORDS);

  // bits in use, a write that sets any other is illegal
  localparam logic [31:0] TRAIN_MASK = 32'h001f_ffff;
  localparam logic [31:0] AMP_MASK = 32'h0000_00ff;
  localparam logic [31:0] LAMBDA_MASK = 32'h000f_ffff;
  localparam logic [31:0] THR_MASK = 32'h0000_ffff;
  localparam logic [31:0] BANK_MASK = 32'h0000_0001;
  localparam logic [31:0] STATUS_MASK = 32'h0000_007f;
  localparam logic [31:0] TBL_CMD_MASK = 32'h0000_03ff;

  // word addresses
  localparam logic [WORD_ADDR_W-1:0] A_ID = 10'h000;
  localparam logic [WORD_ADDR_W-1:0] A_PARAMS = 10'h001;
  localparam logic [WORD_ADDR_W-1:0] A_TRAIN = 10'h002;
  localparam logic [WORD_ADDR_W-1:0] A_AMP = 10'h003;
  localparam logic [WORD_ADDR_W-1:0] A_LAMBDA = 10'h004;
  localparam logic [WORD_ADDR_W-1:0] A_THR = 10'h005;
  localparam logic [WORD_ADDR_W-1:0] A_BANK = 10'h006;
  localparam logic [WORD_ADDR_W-1:0] A_STATUS = 10'h008;
  localparam logic [WORD_ADDR_W-1:0] A_IRQ_EN = 10'h009;
  localparam logic [WORD_ADDR_W-1:0] A_TBL_CMD = 10'h020;
  localparam logic [WORD_ADDR_W-1:0] A_TBL_STATUS = 10'h021;
  localparam logic [WORD_ADDR_W-1:0] A_COUNTER = 10'h040;
  localparam logic [WORD_ADDR_W-1:0] A_TAP_WIN = 10'h100;
  localparam logic [WORD_ADDR_W-1:0] A_COUNTER_END = A_COUNTER + WORD_ADDR_W'(COUNTERS);
  localparam logic [WORD_ADDR_W-1:0] A_TAP_WIN_END = A_TAP_WIN + WORD_ADDR_W'(TAP_WORDS);

  // counter indices
  localparam int C_BURSTS = 0;
  localparam int C_SOLVED = 1;
  localparam int C_FB_QUALITY = 2;
  localparam int C_FB_SHORT = 3;
  localparam int C_FB_BUSY = 4;
  localparam int C_FB_IDENTITY = 5;
  localparam int C_FRAMING_ERR = 6;
  localparam int C_TRUNCATED = 7;

  // status bits
  localparam int S_FRAMING = 0;
  localparam int S_TRUNC = 1;
  localparam int S_FB_QUALITY = 2;
  localparam int S_FB_SHORT = 3;
  localparam int S_FB_BUSY = 4;
  localparam int S_FB_IDENTITY = 5;
  localparam int S_SEQ_ERR = 6;

  logic [T_W-1:0] t_r;
  logic [EQ_M_W-1:0] m_r;
  logic [AMP_W-1:0] amp_r;
  logic [LAMBDA_W-1:0] lambda_r;
  logic [EQ_THR_W-1:0] thr_r;
  logic bank_sel_r;
  bank_t train_r[2];
  logic [STATUS_W-1:0] status_r;
  logic [STATUS_W-1:0] irq_en_r;
  logic [9:0] tbl_cmd_r;
  logic tbl_status_r;
  logic [TAP_WORDS-1:0][31:0] win_r;
  logic [31:0] counter_r[COUNTERS];

  // decode
  logic access;
  logic write;
  logic [WORD_ADDR_W-1:0] word_addr;
  logic aligned;
  logic full_strobe;
  logic [31:0] wdata;
  logic done;
  logic error;
  logic [31:0] rdata;
  logic is_counter;
  logic is_win;
  logic is_train;
  logic train_bank;
  logic [6:0] train_word;
  logic [WIN_IDX_W-1:0] win_index;
  logic [2:0] counter_index;
  logic mapped;
  logic writable;
  logic value_ok;
  logic write_error;
  logic read_error;
  logic tbl_cmd;
  logic reg_done;
  logic reg_write;

  logic [15:0] wr_t_field;
  logic [4:0] wr_m_field;

  bcr_apb_front #(
      .WORD_ADDR_W(WORD_ADDR_W)
  ) u_front (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_access     (access),
      .o_write      (write),
      .o_word       (word_addr),
      .o_aligned    (aligned),
      .o_full_strobe(full_strobe),
      .o_wdata      (wdata),
      .i_done       (done),
      .i_rdata      (rdata),
      .i_error      (error)
  );

  assign is_counter = (word_addr >= A_COUNTER) && (word_addr < A_COUNTER_END);
  assign is_win = (word_addr >= A_TAP_WIN) && (word_addr < A_TAP_WIN_END);
  assign train_bank = word_addr[7];
  assign train_word = word_addr[6:0];
  assign is_train = (word_addr[9:8] == 2'b10) && (int'(train_word) < TRAIN_WORDS);
  assign win_index = WIN_IDX_W'(word_addr - A_TAP_WIN);
  assign counter_index = word_addr[2:0];

  assign wr_t_field = wdata[15:0];
  assign wr_m_field = wdata[20:16];

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b1;
    value_ok = 1'b1;
    if (!aligned) begin
      mapped = 1'b0;
    end else if (is_counter) begin
      writable = 1'b0;
    end else if (!is_win && !is_train) begin
      case (word_addr)
        A_ID, A_PARAMS, A_TBL_STATUS: begin
          writable = 1'b0;
        end
        A_TRAIN: begin
          value_ok = ((wdata & ~TRAIN_MASK) == '0)
                && (wr_t_field[5:0] == '0)
                && (int'(wr_t_field) >= T_MIN)
                && (int'(wr_t_field) <= T_MAX)
                && (int'(wr_m_field) >= 1)
                && (int'(wr_m_field) <= EQ_M_MAX);
        end
        A_AMP: begin
          value_ok = ((wdata & ~AMP_MASK) == '0) && (wdata[7:0] != '0);
        end
        A_TBL_CMD: begin
          value_ok = ((wdata & ~TBL_CMD_MASK) == '0) && (wdata[9:8] != 2'd0);
        end
        A_LAMBDA: begin
          value_ok = (wdata & ~LAMBDA_MASK) == '0;
        end
        A_THR: begin
          value_ok = (wdata & ~THR_MASK) == '0;
        end
        A_BANK: begin
          value_ok = (wdata & ~BANK_MASK) == '0;
        end
        A_STATUS, A_IRQ_EN: begin
          value_ok = (wdata & ~STATUS_MASK) == '0;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  assign write_error = write && (!mapped || !writable || !full_strobe || !value_ok);
  assign read_error = !write && !mapped;
  assign error = write_error || read_error;

  // table commands wait for the acknowledge
  assign tbl_cmd = write && (word_addr == A_TBL_CMD) && !write_error;
  assign o_tbl_req_valid = access && tbl_cmd;
  assign o_tbl_req.op = tbl_op_e'(wdata[9:8]);
  assign o_tbl_req.idx = wdata[7:0];
  assign o_tbl_req.set = tap_set_t'(win_r);

  assign reg_done = access && !tbl_cmd;
  assign reg_write = reg_done && write && !write_error;
  assign done = !tbl_cmd || i_tbl_ack;

  // read mux
  logic [31:0] counter_rdata;
  logic [31:0] train_rdata;

  always_comb begin
    counter_rdata = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (counter_index == 3'(index)) begin
        counter_rdata = counter_r[index];
      end
    end
  end

  assign train_rdata = train_r[train_bank][32*TRAIN_IDX_W'(train_word)+:32];

  always_comb begin
    rdata = '0;
    if (is_counter) begin
      rdata = counter_rdata;
    end else if (is_win) begin
      rdata = win_r[win_index];
    end else if (is_train) begin
      rdata = train_rdata;
    end else begin
      case (word_addr)
        A_ID: rdata = ID_VALUE;
        A_PARAMS: rdata = PARAMS_VALUE;
        A_TRAIN: rdata = {11'd0, 5'(m_r), 16'(t_r)};
        A_AMP: rdata = {24'd0, amp_r};
        A_LAMBDA: rdata = {12'd0, lambda_r};
        A_THR: rdata = {16'd0, thr_r};
        A_BANK: rdata = {31'd0, bank_sel_r};
        A_STATUS: rdata = {25'd0, status_r};
        A_IRQ_EN: rdata = {25'd0, irq_en_r};
        A_TBL_CMD: rdata = {22'd0, tbl_cmd_r};
        A_TBL_STATUS: rdata = {31'd0, tbl_status_r};
        default: rdata = '0;
      endcase
    end
    if (!mapped) begin
      rdata = '0;
    end
  end

  // Writes to the configuration and the training memory take effect one cycle
  // after the access, so that a burst whose first beat meets the access sees the
  // old settings, as ingress samples them a cycle after the first beat.
  logic wr_cfg;
  logic wr_valid_r;
  logic [WORD_ADDR_W-1:0] wr_addr_r;
  logic [31:0] wr_data_r;

  always_comb begin
    wr_cfg = 1'b0;
    if (is_train) begin
      wr_cfg = 1'b1;
    end else begin
      case (word_addr)
        A_TRAIN, A_AMP, A_LAMBDA, A_THR, A_BANK: wr_cfg = 1'b1;
        default: wr_cfg = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= reg_write && wr_cfg;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r <= word_addr;
    wr_data_r <= wdata;
  end

  // configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_r        <= T_W'(T_RESET);
      m_r        <= EQ_M_W'(EQ_M_RESET);
      amp_r      <= AMP_W'(AMP_RESET);
      lambda_r   <= LAMBDA_W'(LAMBDA_RESET);
      thr_r      <= EQ_THR_W'(EQ_THR_RESET);
      bank_sel_r <= 1'b0;
    end else if (wr_valid_r) begin
      case (wr_addr_r)
        A_TRAIN: begin
          t_r <= T_W'(wr_data_r[15:0]);
          m_r <= EQ_M_W'(wr_data_r[20:16]);
        end
        A_AMP: amp_r <= wr_data_r[AMP_W-1:0];
        A_LAMBDA: lambda_r <= wr_data_r[LAMBDA_W-1:0];
        A_THR: thr_r <= wr_data_r[EQ_THR_W-1:0];
        A_BANK: bank_sel_r <= wr_data_r[0];
        default: begin
        end
      endcase
    end
  end

  // training memory, not cleared by reset
  always_ff @(posedge i_clk) begin
    if (wr_valid_r && (wr_addr_r[9:8] == 2'b10)) begin
      train_r[wr_addr_r[7]][32*TRAIN_IDX_W'(wr_addr_r[6:0])+:32] <= wr_data_r;
    end
  end

  // interrupt enable and table command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_en_r     <= '0;
      tbl_cmd_r    <= '0;
      tbl_status_r <= 1'b0;
    end else begin
      if (reg_write && (word_addr == A_IRQ_EN)) begin
        irq_en_r <= wdata[STATUS_W-1:0];
      end
      if (o_tbl_req_valid && i_tbl_ack) begin
        tbl_cmd_r <= wdata[9:0];
        if (o_tbl_req.op == TBL_READ) begin
          tbl_status_r <= i_tbl_rsp.valid;
        end
      end
    end
  end

  // tap window, not cleared by reset
  always_ff @(posedge i_clk) begin
    if (o_tbl_req_valid && i_tbl_ack && (o_tbl_req.op == TBL_READ)) begin
      win_r <= (TAP_WORDS * 32)'(i_tbl_rsp.set);
    end else if (reg_write && is_win) begin
      win_r[win_index] <= wdata;
    end
  end

  // counters, modulo 2^32
  logic [COUNTERS-1:0] counter_inc;

  always_comb begin
    counter_inc = '0;
    counter_inc[C_BURSTS] = i_events.burst_in;
    counter_inc[C_SOLVED] = i_events.solved;
    counter_inc[C_FB_QUALITY] = i_events.fb_quality;
    counter_inc[C_FB_SHORT] = i_events.fb_short;
    counter_inc[C_FB_BUSY] = i_events.fb_busy;
    counter_inc[C_FB_IDENTITY] = i_events.fb_identity;
    counter_inc[C_FRAMING_ERR] = i_events.framing_err;
    counter_inc[C_TRUNCATED] = i_events.truncated;
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < COUNTERS; index++) begin
      if (!i_rst_n) begin
        counter_r[index] <= '0;
      end else if (counter_inc[index]) begin
        counter_r[index] <= counter_r[index] + 32'd1;
      end
    end
  end

  // sticky status, an event wins over a clear in the same cycle
  logic [STATUS_W-1:0] status_set;
  logic [STATUS_W-1:0] status_clear;

  always_comb begin
    status_set = '0;
    status_set[S_FRAMING] = i_events.framing_err;
    status_set[S_TRUNC] = i_events.truncated;
    status_set[S_FB_QUALITY] = i_events.fb_quality;
    status_set[S_FB_SHORT] = i_events.fb_short;
    status_set[S_FB_BUSY] = i_events.fb_busy;
    status_set[S_FB_IDENTITY] = i_events.fb_identity;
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

  assign o_irq = i_rst_n && |(status_r & irq_en_r);

  // configuration out
  assign o_cfg.t = t_r;
  assign o_cfg.m = m_r;
  assign o_cfg.amp = amp_r;
  assign o_cfg.lambda = lambda_r;
  assign o_cfg.thr = thr_r;
  assign o_cfg.bank = bank_sel_r;
  assign o_bank0 = train_r[0];
  assign o_bank1 = train_r[1];

  // checks
  property p_tbl_req_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_req_valid && !i_tbl_ack |=> o_tbl_req_valid && $stable(o_tbl_req);
  endproperty

  // A one-cycle reset drops the request while the acknowledge of the cycle before is still
  // out, and disable iff reads the reset after the edge has released it, so the check takes
  // the sampled i_rst_n as well.
  property p_ack_needs_req;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_tbl_ack |-> o_tbl_req_valid;
  endproperty

  property p_tbl_op_legal;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_req_valid |-> (o_tbl_req.op != TBL_NONE);
  endproperty

  property p_config_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    (int'(t_r) >= T_MIN) && (int'(t_r) <= T_MAX) && (int'(t_r) % T_STEP == 0)
        && (int'(m_r) >= 1) && (int'(m_r) <= EQ_M_MAX) && (amp_r != '0);
  endproperty

  a_tbl_req_held :
  assert property (p_tbl_req_held);
  a_ack_needs_req :
  assert property (p_ack_needs_req);
  a_tbl_op_legal :
  assert property (p_tbl_op_legal);
  a_config_legal :
  assert property (p_config_legal);

endmodule
