module bcr_nco_lut
  import bcr_pkg::*;
(
    input  logic                        i_clk,
    input  logic        [LUT_IDX_W-1:0] i_idx,
    output logic signed [    LUT_W-1:0] o_cos,
    output logic signed [    LUT_W-1:0] o_sin
);

  localparam int OFFSET_W = LUT_IDX_W - 2;

  logic        [         1:0] quadrant;
  logic        [OFFSET_W-1:0] offset;
  logic signed [   LUT_W-1:0] cos_mag;
  logic signed [   LUT_W-1:0] sin_mag;
  logic signed [   LUT_W-1:0] cos_next;
  logic signed [   LUT_W-1:0] sin_next;

  // quarter-wave lookup
  assign quadrant = i_idx[LUT_IDX_W-1-:2];
  assign offset   = i_idx[OFFSET_W-1:0];
  assign cos_mag  = LUT_W'(bcr_sincos_pkg::QCOS[offset]);
  assign sin_mag  = LUT_W'(bcr_sincos_pkg::QSIN[offset]);

  always_comb begin
    case (quadrant)
      2'd0: begin
        cos_next = cos_mag;
        sin_next = sin_mag;
      end
      2'd1: begin
        cos_next = -sin_mag;
        sin_next = cos_mag;
      end
      2'd2: begin
        cos_next = -cos_mag;
        sin_next = -sin_mag;
      end
      2'd3: begin
        cos_next = sin_mag;
        sin_next = -cos_mag;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_cos <= cos_next;
    o_sin <= sin_next;
  end

  // checks
  initial begin
    assert (bcr_sincos_pkg::LUT_QUARTER == (1 << OFFSET_W) && bcr_sincos_pkg::LUT_MAG_W < LUT_W)
    else $error("bcr_nco_lut: table shape does not match LUT_IDX_W and LUT_W");
  end

endmodule
