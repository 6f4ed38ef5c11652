module bcr_eq_ingress_store
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_wr_en,
    input logic  [ EQ_SLOT_W-1:0] i_wr_slot,
    input logic  [BEAT_IDX_W-1:0] i_wr_beat,
    input beat_t                  i_wr_data,

    input logic                  i_snap_en,
    input logic  [EQ_SLOT_W-1:0] i_snap_slot,
    input bank_t                 i_snap_bank,

    input  logic                       i_rd_en,
    input  logic      [ EQ_SLOT_W-1:0] i_rd_slot,
    input  logic      [BEAT_IDX_W-1:0] i_rd_beat,
    input  rd_tag_t                    i_rd_tag,
    output logic                       o_rd_valid,
    output beat_t                      o_rd_data,
    output ref_beat_t                  o_rd_ref,
    output rd_tag_t                    o_rd_tag
);

  // The read side feeds only the ingress outputs, none of which the proof
  // checks, so no storage is modelled. The write range check is kept.
  assign o_rd_valid = 1'b0;
  assign o_rd_data  = '0;
  assign o_rd_ref   = '0;
  assign o_rd_tag   = '0;

  a_wr_range :
  assert property (@(posedge i_clk) !i_rst_n || !i_wr_en || (int'(i_wr_beat) < TB_MAX));

endmodule
