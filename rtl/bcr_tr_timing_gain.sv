module bcr_tr_timing_gain
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
  import bcr_tr_coef_pkg::*;
#(
    parameter int PIPE = 9
) (
    input  logic                  i_clk,
    input  logic [    TR_E_W-1:0] i_energy,
    input  logic [TR_LEVEL_W-1:0] i_level,
    output logic [    TR_G_W-1:0] o_gain
);

  localparam int MANT_W = 20;
  localparam int A_W = 4;
  localparam int YSQ_W = 2 * TR_RSQ_W;
  localparam int YSQ_HALF = YSQ_W / 2;
  localparam int MY_W = MANT_W + YSQ_W;
  localparam int T_W = MY_W - 1;
  localparam int T_HALF = 27;
  localparam int Y1_W = TR_RSQ_W + 1;
  localparam int LY_W = TR_LEVEL_W + Y1_W;
  localparam int SCALED_W = LY_W + 10;
  localparam int D_SHIFT = (TR_D == 128) ? 13 : 14;
  localparam logic signed [T_W-1:0] THREE = T_W'(3) <<< 50;
  localparam logic [SCALED_W-1:0] G_MAX = SCALED_W'((1 << TR_G_W) - 1);

  function automatic logic [4:0] bitlen(input logic [TR_E_W-1:0] value);
    logic [4:0] length;
    length = '0;
    for (int bit_idx = 0; bit_idx < TR_E_W; bit_idx++) begin
      if (value[bit_idx]) begin
        length = 5'(bit_idx + 1);
      end
    end
    return length;
  endfunction

  // mantissa and exponent
  logic [    MANT_W-1:0] m_1_r;
  logic [       A_W-1:0] a_1_r;
  logic [TR_LEVEL_W-1:0] level_1_r;
  logic [       A_W-1:0] a_in;

  always_comb begin
    a_in = A_W'((5'd20 - bitlen(i_energy)) >> 1);
  end

  always_ff @(posedge i_clk) begin
    m_1_r     <= MANT_W'(i_energy) << (2 * a_in);
    a_1_r     <= a_in;
    level_1_r <= i_level;
  end

  // table seed
  logic [  TR_RSQ_W-1:0] y0_2_r;
  logic [    MANT_W-1:0] m_2_r;
  logic [       A_W-1:0] a_2_r;
  logic [TR_LEVEL_W-1:0] level_2_r;

  always_ff @(posedge i_clk) begin
    y0_2_r    <= TR_RSQ[m_1_r[MANT_W-1-:TR_RSQ_IDX_W]];
    m_2_r     <= m_1_r;
    a_2_r     <= a_1_r;
    level_2_r <= level_1_r;
  end

  // Newton step, y0 (3 2^50 - m y0^2) / 2^51
  logic [     YSQ_W-1:0] ysq_3_r;
  logic [  TR_RSQ_W-1:0] y0_3_r;
  logic [    MANT_W-1:0] m_3_r;
  logic [       A_W-1:0] a_3_r;
  logic [TR_LEVEL_W-1:0] level_3_r;

  always_ff @(posedge i_clk) begin
    ysq_3_r   <= YSQ_W'(y0_2_r) * YSQ_W'(y0_2_r);
    y0_3_r    <= y0_2_r;
    m_3_r     <= m_2_r;
    a_3_r     <= a_2_r;
    level_3_r <= level_2_r;
  end

  logic [  MY_W-YSQ_HALF-1:0] my_hi_4_r;
  logic [MANT_W+YSQ_HALF-1:0] my_lo_4_r;
  logic [       TR_RSQ_W-1:0] y0_4_r;
  logic [            A_W-1:0] a_4_r;
  logic [     TR_LEVEL_W-1:0] level_4_r;

  always_ff @(posedge i_clk) begin
    my_hi_4_r <= (MY_W - YSQ_HALF)'(m_3_r) * (MY_W - YSQ_HALF)'(ysq_3_r[YSQ_W-1:YSQ_HALF]);
    my_lo_4_r <= (MANT_W + YSQ_HALF)'(m_3_r) * (MANT_W + YSQ_HALF)'(ysq_3_r[YSQ_HALF-1:0]);
    y0_4_r    <= y0_3_r;
    a_4_r     <= a_3_r;
    level_4_r <= level_3_r;
  end

  logic signed [       T_W-1:0] t_5_r;
  logic        [  TR_RSQ_W-1:0] y0_5_r;
  logic        [       A_W-1:0] a_5_r;
  logic        [TR_LEVEL_W-1:0] level_5_r;

  always_ff @(posedge i_clk) begin
    t_5_r     <= THREE - T_W'({my_hi_4_r, YSQ_HALF'(0)}) - T_W'(my_lo_4_r);
    y0_5_r    <= y0_4_r;
    a_5_r     <= a_4_r;
    level_5_r <= level_4_r;
  end

  localparam int P_W = TR_RSQ_W + T_HALF + 1;

  logic signed [P_W-1:0] yt_hi_6_r;
  logic signed [P_W-1:0] yt_lo_6_r;
  logic [A_W-1:0] a_6_r;
  logic [TR_LEVEL_W-1:0] level_6_r;

  always_ff @(posedge i_clk) begin
    yt_hi_6_r <= $signed({1'b0, y0_5_r}) * $signed(t_5_r[T_W-1:T_HALF]);
    yt_lo_6_r <= $signed({1'b0, y0_5_r}) * $signed({1'b0, t_5_r[T_HALF-1:0]});
    a_6_r     <= a_5_r;
    level_6_r <= level_5_r;
  end

  localparam int YT_W = P_W + T_HALF;

  logic signed [YT_W-1:0] yt;
  logic [Y1_W-1:0] y1_7_r;
  logic [A_W-1:0] a_7_r;
  logic [TR_LEVEL_W-1:0] level_7_r;

  always_comb begin
    yt = (YT_W'(yt_hi_6_r) <<< T_HALF) + YT_W'(yt_lo_6_r);
  end

  always_ff @(posedge i_clk) begin
    y1_7_r    <= Y1_W'(yt >>> 51);
    a_7_r     <= a_6_r;
    level_7_r <= level_6_r;
  end

  // level and scale
  logic [LY_W-1:0] ly_8_r;
  logic [A_W-1:0] a_8_r;
  logic [SCALED_W-1:0] scaled;

  always_ff @(posedge i_clk) begin
    ly_8_r <= LY_W'(level_7_r) * LY_W'(y1_7_r);
    a_8_r  <= a_7_r;
  end

  always_comb begin
    scaled = (SCALED_W'(ly_8_r) << a_8_r) >> D_SHIFT;
  end

  always_ff @(posedge i_clk) begin
    o_gain <= (scaled > G_MAX) ? TR_G_W'(G_MAX) : TR_G_W'(scaled);
  end

  // checks
  initial begin
    assert (PIPE == 9)
    else $error("bcr_tr_timing_gain: the pipeline has 9 stages, not %0d", PIPE);
    assert (TR_D == 128 || TR_D == 32)
    else $error("bcr_tr_timing_gain: no gain scale for a pattern of %0d symbols", TR_D);
    assert (TR_E_W <= MANT_W - 1)
    else $error("bcr_tr_timing_gain: energy of %0d bits", TR_E_W);
  end

endmodule
