module bcr_tr_regs
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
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

    // time and events
    input logic       [TR_TS_W-1:0] i_now,
    input tr_events_t               i_events,

    // settings
    output logic [  TR_THR_W-1:0] o_thr,
    output logic [TR_LEVEL_W-1:0] o_level,
    output logic [    TR_H_W-1:0] o_half,
    output logic [  TR_PAT_W-1:0] o_pattern,
    output logic                  o_irq
);

  localparam logic [31:0] ID_VALUE = 32'h4254_0001;
  localparam logic [31:0] PARAMS_VALUE = {8'd0, 8'(TR_D), 8'(TR_W_MAX), 8'(LANES)};
  localparam int WORD_ADDR_W = 10;
  localparam int COUNTERS = 9;
  localparam int COUNTER_IDX_W = $clog2(COUNTERS);
  localparam int PAT_IDX_W = (TR_PAT_WORDS > 1) ? $clog2(TR_PAT_WORDS) : 1;

  // bits in use, a write that sets any other is refused
  localparam logic [31:0] THR_MASK = 32'(((64'd1 << TR_THR_W) - 1));
  localparam logic [31:0] LEVEL_MASK = 32'(((64'd1 << TR_LEVEL_W) - 1));
  localparam logic [31:0] SMOOTH_MASK = 32'(((64'd1 << TR_H_W) - 1));
  localparam logic [31:0] COMMIT_MASK = 32'h0000_0001;
  localparam logic [31:0] STATUS_MASK = 32'(((64'd1 << TR_STATUS_W) - 1));

  // word addresses
  localparam logic [WORD_ADDR_W-1:0] A_ID = 10'h000;
  localparam logic [WORD_ADDR_W-1:0] A_PARAMS = 10'h001;
  localparam logic [WORD_ADDR_W-1:0] A_THR = 10'h002;
  localparam logic [WORD_ADDR_W-1:0] A_LEVEL = 10'h003;
  localparam logic [WORD_ADDR_W-1:0] A_SMOOTH = 10'h004;
  localparam logic [WORD_ADDR_W-1:0] A_PAT_COMMIT = 10'h005;
  localparam logic [WORD_ADDR_W-1:0] A_TIME = 10'h006;
  localparam logic [WORD_ADDR_W-1:0] A_STATUS = 10'h008;
  localparam logic [WORD_ADDR_W-1:0] A_IRQ_EN = 10'h009;
  localparam logic [WORD_ADDR_W-1:0] A_COUNTER = 10'h040;
  localparam logic [WORD_ADDR_W-1:0] A_PATTERN = 10'h100;
  localparam logic [WORD_ADDR_W-1:0] A_COUNTER_END = A_COUNTER + WORD_ADDR_W'(COUNTERS);
  localparam logic [WORD_ADDR_W-1:0] A_PATTERN_END = A_PATTERN + WORD_ADDR_W'(TR_PAT_WORDS);

  // counter indices
  localparam int C_GRANTS = 0;
  localparam int C_REF_RANGE = 1;
  localparam int C_REF_LATE = 2;
  localparam int C_REF_ORDER = 3;
  localparam int C_REF_OVERLAP = 4;
  localparam int C_FOUND = 5;
  localparam int C_NOT_FOUND = 6;
  localparam int C_LIMIT = 7;
  localparam int C_GAPS = 8;

  logic [    TR_THR_W-1:0]       thr_r;
  logic [  TR_LEVEL_W-1:0]       level_r;
  logic [      TR_H_W-1:0]       half_r;
  logic [TR_PAT_WORDS-1:0][31:0] pattern_buf_r;
  logic [TR_PAT_WORDS-1:0][31:0] pattern_r;
  logic [ TR_STATUS_W-1:0]       status_r;
  logic [ TR_STATUS_W-1:0]       irq_en_r;
  logic [            31:0]       counter_r     [COUNTERS];

  // decode
  logic                          access;
  logic                          write;
  logic [ WORD_ADDR_W-1:0]       word_addr;
  logic                          aligned;
  logic                          full_strobe;
  logic [            31:0]       wdata;
  logic                          error;
  logic [            31:0]       rdata;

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
      .i_done       (1'b1),
      .i_rdata      (rdata),
      .i_error      (error)
  );

  logic                     is_counter;
  logic                     is_pattern;
  logic [COUNTER_IDX_W-1:0] counter_index;
  logic [    PAT_IDX_W-1:0] pattern_index;
  logic                     mapped;
  logic                     writable;
  logic                     value_ok;
  logic                     write_error;
  logic                     read_error;
  logic                     reg_write;

  assign is_counter = (word_addr >= A_COUNTER) && (word_addr < A_COUNTER_END);
  assign is_pattern = (word_addr >= A_PATTERN) && (word_addr < A_PATTERN_END);
  assign counter_index = COUNTER_IDX_W'(word_addr - A_COUNTER);
  assign pattern_index = PAT_IDX_W'(word_addr - A_PATTERN);

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b1;
    value_ok = 1'b1;
    if (!aligned) begin
      mapped = 1'b0;
    end else if (is_counter) begin
      writable = 1'b0;
    end else if (!is_pattern) begin
      case (word_addr)
        A_ID, A_PARAMS, A_TIME: begin
          writable = 1'b0;
        end
        A_THR: begin
          value_ok = (wdata & ~THR_MASK) == '0;
        end
        A_LEVEL: begin
          value_ok = ((wdata & ~LEVEL_MASK) == '0) && (wdata != '0);
        end
        A_SMOOTH: begin
          value_ok = ((wdata & ~SMOOTH_MASK) == '0)
                && (wdata >= 32'(TR_H_MIN))
                && (wdata <= 32'(TR_H_MAX));
        end
        A_PAT_COMMIT: begin
          value_ok = (wdata & ~COMMIT_MASK) == '0;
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
  assign reg_write = access && write && !write_error;

  // read mux
  logic [31:0] counter_rdata;

  always_comb begin
    counter_rdata = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (counter_index == COUNTER_IDX_W'(index)) begin
        counter_rdata = counter_r[index];
      end
    end
  end

  always_comb begin
    rdata = '0;
    if (is_counter) begin
      rdata = counter_rdata;
    end else if (is_pattern) begin
      rdata = pattern_buf_r[pattern_index];
    end else begin
      case (word_addr)
        A_ID: rdata = ID_VALUE;
        A_PARAMS: rdata = PARAMS_VALUE;
        A_THR: rdata = 32'(thr_r);
        A_LEVEL: rdata = 32'(level_r);
        A_SMOOTH: rdata = 32'(half_r);
        A_TIME: rdata = i_now;
        A_STATUS: rdata = 32'(status_r);
        A_IRQ_EN: rdata = 32'(irq_en_r);
        default: rdata = '0;
      endcase
    end
    if (!mapped) begin
      rdata = '0;
    end
  end

  // Settings and pattern writes take effect one cycle after the access. The
  // detector captures the settings a cycle after a window's first beat is at
  // the port, and a write that completes in that cycle of the first beat must
  // not reach the window.
  logic                   setting;
  logic                   wr_valid_r;
  logic [WORD_ADDR_W-1:0] wr_addr_r;
  logic [           31:0] wr_data_r;
  logic                   wr_pattern;
  logic [  PAT_IDX_W-1:0] wr_pattern_index;

  assign setting = is_pattern || (word_addr == A_THR) || (word_addr == A_LEVEL)
      || (word_addr == A_SMOOTH) || (word_addr == A_PAT_COMMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= reg_write && setting;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r <= word_addr;
    wr_data_r <= wdata;
  end

  assign wr_pattern = (wr_addr_r >= A_PATTERN) && (wr_addr_r < A_PATTERN_END);
  assign wr_pattern_index = PAT_IDX_W'(wr_addr_r - A_PATTERN);

  // settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thr_r   <= TR_THR_W'(TR_THR_RESET);
      level_r <= TR_LEVEL_W'(TR_LEVEL_RESET);
      half_r  <= TR_H_W'(TR_H_RESET);
    end else if (wr_valid_r) begin
      case (wr_addr_r)
        A_THR: thr_r <= wr_data_r[TR_THR_W-1:0];
        A_LEVEL: level_r <= wr_data_r[TR_LEVEL_W-1:0];
        A_SMOOTH: half_r <= wr_data_r[TR_H_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // pattern buffer and active pattern, copied whole on a commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pattern_buf_r <= '0;
      pattern_r     <= '0;
    end else if (wr_valid_r) begin
      if (wr_pattern) begin
        pattern_buf_r[wr_pattern_index] <= wr_data_r;
      end
      if ((wr_addr_r == A_PAT_COMMIT) && wr_data_r[0]) begin
        pattern_r <= pattern_buf_r;
      end
    end
  end

  // interrupt enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_en_r <= '0;
    end else if (reg_write && (word_addr == A_IRQ_EN)) begin
      irq_en_r <= wdata[TR_STATUS_W-1:0];
    end
  end

  // counters, modulo 2^32
  logic [COUNTERS-1:0] counter_inc;

  always_comb begin
    counter_inc = '0;
    counter_inc[C_GRANTS] = i_events.grant;
    counter_inc[C_REF_RANGE] = i_events.range;
    counter_inc[C_REF_LATE] = i_events.late;
    counter_inc[C_REF_ORDER] = i_events.order;
    counter_inc[C_REF_OVERLAP] = i_events.overlap;
    counter_inc[C_FOUND] = i_events.found;
    counter_inc[C_NOT_FOUND] = i_events.not_found;
    counter_inc[C_LIMIT] = i_events.limit;
    counter_inc[C_GAPS] = i_events.gap;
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
  logic [TR_STATUS_W-1:0] status_set;
  logic [TR_STATUS_W-1:0] status_clear;

  always_comb begin
    status_set = '0;
    status_set[TR_ST_RANGE] = i_events.range;
    status_set[TR_ST_LATE] = i_events.late;
    status_set[TR_ST_ORDER] = i_events.order;
    status_set[TR_ST_OVERLAP] = i_events.overlap;
    status_set[TR_ST_NOT_FOUND] = i_events.not_found;
    status_set[TR_ST_LIMIT] = i_events.limit;
    status_set[TR_ST_GAP] = i_events.gap;
  end

  assign status_clear = (reg_write && (word_addr == A_STATUS)) ? wdata[TR_STATUS_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= (status_r & ~status_clear) | status_set;
    end
  end

  assign o_irq = i_rst_n && |(status_r & irq_en_r);

  // settings out
  assign o_thr = thr_r;
  assign o_level = level_r;
  assign o_half = half_r;
  assign o_pattern = pattern_r;

  // checks
  property p_level_legal;
    @(posedge i_clk) disable iff (!i_rst_n) level_r != '0;
  endproperty

  property p_half_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    (half_r >= TR_H_W'(TR_H_MIN)) && (half_r <= TR_H_W'(TR_H_MAX));
  endproperty

  property p_error_writes_nothing;
    @(posedge i_clk) disable iff (!i_rst_n) o_pslverr |=> !wr_valid_r;
  endproperty

  property p_write_needs_access;
    @(posedge i_clk) disable iff (!i_rst_n) reg_write |-> o_pready && !o_pslverr;
  endproperty

  a_level_legal :
  assert property (p_level_legal);
  a_half_legal :
  assert property (p_half_legal);
  a_error_writes_nothing :
  assert property (p_error_writes_nothing);
  a_write_needs_access :
  assert property (p_write_needs_access);

endmodule
