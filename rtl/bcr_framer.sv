module bcr_framer
  import bcr_pkg::*;
#(
    parameter int SPACING = START_SPACING
) (
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic      i_s_tvalid,
    input beat_t     i_s_tdata,
    input tuser_in_t i_s_tuser,
    input logic      i_s_tlast,

    // registered beat
    output logic      o_valid,
    output beat_t     o_data,
    output tuser_in_t o_user,
    output logic      o_last,

    // framing of the registered beat
    output logic o_take_start,
    output logic o_take,
    output logic o_framing_err
);

  localparam int GAP_W = $clog2(SPACING + 1);

  if (SPACING < 1) begin : g_bad_spacing
    $error("bcr_framer: SPACING %0d is under 1", SPACING);
  end

  // input register
  logic      in_valid_r;
  beat_t     in_data_r;
  tuser_in_t in_user_r;
  logic      in_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_s_tvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_tvalid) begin
      in_data_r <= i_s_tdata;
      in_user_r <= i_s_tuser;
      in_last_r <= i_s_tlast;
    end
  end

  // framing
  logic             open_r;
  logic             discard_r;
  logic [GAP_W-1:0] gap_r;
  logic             open_next;
  logic             discard_next;
  logic             in_start;
  logic             spacing_ok;
  logic             take_start;
  logic             take_cont;

  assign in_start   = in_valid_r && in_user_r.start;
  assign spacing_ok = (gap_r >= GAP_W'(SPACING));
  assign take_start = in_start && spacing_ok;
  assign take_cont  = in_valid_r && !in_user_r.start && open_r;

  always_comb begin
    open_next    = open_r;
    discard_next = discard_r;
    if (!in_valid_r) begin
      open_next = 1'b0;
    end else if (in_user_r.start) begin
      open_next    = spacing_ok && !in_last_r;
      discard_next = !spacing_ok && !in_last_r;
    end else if (in_last_r) begin
      open_next    = 1'b0;
      discard_next = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      discard_r <= 1'b0;
      gap_r     <= GAP_W'(SPACING);
    end else begin
      open_r    <= open_next;
      discard_r <= discard_next;
      if (take_start) begin
        gap_r <= GAP_W'(1);
      end else if (!spacing_ok) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  assign o_valid = in_valid_r;
  assign o_data = in_data_r;
  assign o_user = in_user_r;
  assign o_last = in_last_r;
  assign o_take_start = take_start;
  assign o_take = take_start || take_cont;
  assign o_framing_err = (in_start && !spacing_ok)
                      || (in_valid_r && !in_user_r.start && !open_r && !discard_r);

  // checks
`ifndef SYNTHESIS
  `define BCR_FRAMER_CHECKS
`elsif FORMAL
  `define BCR_FRAMER_CHECKS
`endif

`ifdef BCR_FRAMER_CHECKS
  // cycles since the last accepted start, saturating
  logic [GAP_W-1:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= GAP_W'(SPACING);
    end else if (take_start) begin
      since_r <= GAP_W'(1);
    end else if (since_r != GAP_W'(SPACING)) begin
      since_r <= since_r + 1'b1;
    end
  end

`ifdef FORMAL
  a_start_spacing :
  assert property (@(posedge i_clk) !i_rst_n || !take_start || (since_r == GAP_W'(SPACING)));
  a_open_discard :
  assert property (@(posedge i_clk) !i_rst_n || !(open_r && discard_r));
  a_take_one :
  assert property (@(posedge i_clk) !i_rst_n || !(o_take && o_framing_err));
`else
  property p_start_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) take_start |-> (since_r == GAP_W'(SPACING));
  endproperty

  property p_open_discard;
    @(posedge i_clk) disable iff (!i_rst_n) !(open_r && discard_r);
  endproperty

  property p_take_one;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_take && o_framing_err);
  endproperty

  a_start_spacing :
  assert property (p_start_spacing);
  a_open_discard :
  assert property (p_open_discard);
  a_take_one :
  assert property (p_take_one);
`endif
`endif
  `undef BCR_FRAMER_CHECKS

endmodule
