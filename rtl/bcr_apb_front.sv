module bcr_apb_front #(
    parameter int WORD_ADDR_W = 10
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_psel,
    input  logic                   i_penable,
    input  logic                   i_pwrite,
    input  logic [           11:0] i_paddr,
    input  logic [           31:0] i_pwdata,
    input  logic [            3:0] i_pstrb,
    input  logic [            2:0] i_pprot,
    output logic                   o_pready,
    output logic [           31:0] o_prdata,
    output logic                   o_pslverr,
    // register side
    output logic                   o_access,
    output logic                   o_write,
    output logic [WORD_ADDR_W-1:0] o_word,
    output logic                   o_aligned,
    output logic                   o_full_strobe,
    output logic [           31:0] o_wdata,
    input  logic                   i_done,
    input  logic [           31:0] i_rdata,
    input  logic                   i_error
);

  // access phase, none in reset
  assign o_access = i_rst_n && i_psel && i_penable;

  // request fields
  assign o_write = i_pwrite;
  assign o_word = i_paddr[WORD_ADDR_W+1:2];
  assign o_aligned = i_paddr[1:0] == 2'd0;
  assign o_full_strobe = i_pstrb == 4'hf;
  assign o_wdata = i_pwdata;

  // response
  assign o_pready = o_access && i_done;
  assign o_pslverr = o_pready && i_error;
  assign o_prdata = i_rdata;

  logic unused_ok;
  assign unused_ok = &{1'b0, i_pprot, i_paddr};

  // checks
  if (WORD_ADDR_W < 1 || WORD_ADDR_W > 10) begin : g_word_addr_w_bad
    $error("bcr_apb_front: WORD_ADDR_W %0d is outside 1 to 10", WORD_ADDR_W);
  end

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
    o_access && !o_pready |=> i_psel && i_penable && $stable(
        {i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot}
    );
  endproperty

  property p_enable_ends;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !i_penable;
  endproperty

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

endmodule
