module bcr_eq_ingress_store
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // training beat write
    input logic                   i_wr_en,
    input logic  [ EQ_SLOT_W-1:0] i_wr_slot,
    input logic  [BEAT_IDX_W-1:0] i_wr_beat,
    input beat_t                  i_wr_data,

    // reference snapshot
    input logic                  i_snap_en,
    input logic  [EQ_SLOT_W-1:0] i_snap_slot,
    input bank_t                 i_snap_bank,

    // reads
    input  logic                       i_rd_en,
    input  logic      [ EQ_SLOT_W-1:0] i_rd_slot,
    input  logic      [BEAT_IDX_W-1:0] i_rd_beat,
    input  rd_tag_t                    i_rd_tag,
    output logic                       o_rd_valid,
    output beat_t                      o_rd_data,
    output ref_beat_t                  o_rd_ref,
    output rd_tag_t                    o_rd_tag
);

  localparam int WORDS = EQ_SLOTS * TB_MAX;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int REF_BEAT_W = $bits(ref_beat_t);

  // word of a slot's training beat
  function automatic logic [ADDR_W-1:0] word_addr(input logic [EQ_SLOT_W-1:0] slot,
                                                  input logic [BEAT_IDX_W-1:0] beat);
    return (slot != '0) ? ADDR_W'(TB_MAX) + ADDR_W'(beat) : ADDR_W'(beat);
  endfunction

  // reference snapshots
  bank_t snap_r[EQ_SLOTS];

  always_ff @(posedge i_clk) begin
    if (i_snap_en) begin
      snap_r[i_snap_slot] <= i_snap_bank;
    end
  end

  // request register
  logic                     req_valid_r;
  logic    [ EQ_SLOT_W-1:0] req_slot_r;
  logic    [BEAT_IDX_W-1:0] req_beat_r;
  rd_tag_t                  req_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      req_slot_r <= i_rd_slot;
      req_beat_r <= i_rd_beat;
      req_tag_r  <= i_rd_tag;
    end
  end

  // training beats
  // A read never meets the write of the same word: a slot is read only once
  // its training beats are in, so the ram needs no bypass. The ram is read in
  // the cycle of the request and its data registered, so that o_rd_data
  // leaves a register in the same cycle as the request's reference and tag.
  logic  [ADDR_W-1:0] wr_addr;
  beat_t              ram_rdata;
  beat_t              out_data_r;

  assign wr_addr = word_addr(i_wr_slot, i_wr_beat);

  bcr_ram_1r1w #(
      .WIDTH (BEAT_W),
      .DEPTH (WORDS),
      .BYPASS(1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_en),
      .i_waddr(wr_addr),
      .i_wdata(i_wr_data),
      .i_re   (i_rd_en),
      .i_raddr(word_addr(i_rd_slot, i_rd_beat)),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      out_data_r <= ram_rdata;
    end
  end

  assign o_rd_data = out_data_r;

  // reference of the beat
  logic      out_valid_r;
  rd_tag_t   out_tag_r;
  ref_beat_t out_ref_r;
  bank_t     req_bank;

  assign req_bank = snap_r[req_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= req_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      out_tag_r <= req_tag_r;
      out_ref_r <= req_bank[REF_BEAT_W*req_beat_r+:REF_BEAT_W];
    end
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd_ref   = out_ref_r;
  assign o_rd_tag   = out_tag_r;

  // checks
  property p_wr_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (int'(i_wr_beat) < TB_MAX);
  endproperty

  property p_rd_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (int'(i_rd_beat) < TB_MAX);
  endproperty

  // the word is not written in the cycle after its read either
  logic [ADDR_W-1:0] req_addr;

  assign req_addr = word_addr(req_slot_r, req_beat_r);

  property p_rd_apart;
    @(posedge i_clk) (req_valid_r && i_wr_en) |-> (wr_addr != req_addr);
  endproperty

  a_wr_range :
  assert property (p_wr_range);
  a_rd_range :
  assert property (p_rd_range);
  a_rd_apart :
  assert property (p_rd_apart);

endmodule
