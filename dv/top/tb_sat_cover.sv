// The saturate function of bcr_pkg holds no coverage point, so each arm that can saturate is
// covered here from the operands of its call.

module tb_pow4_sat_cover
  import bcr_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_tap_valid,
    input beat_t                             i_tap_data,
    input logic        [LANES-1:0]           tap_lane_on,
    input logic                              sq_valid_r,
    input logic        [2*LANES*2*SQ_W-1:0]  sq_r,
    input logic        [2*LANES*2*(SQ_W+1)-1:0] sd_r
);

  localparam longint SQ_HIGH = (longint'(1) << (SQ_W - 1)) - 1;
  localparam longint Z_HIGH = (longint'(1) << (Z_W - 1)) - 1;
  localparam longint Z_LOW = -(longint'(1) << (Z_W - 1));

  // first squaring, imaginary part
  logic [1:0] sq_im_high;

  always_comb begin
    sq_im_high = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < 2; pol++) begin
        cplx_t  r;
        longint wide;
        r = (pol == 0) ? i_tap_data.x[lane] : i_tap_data.y[lane];
        wide = (2 * longint'(r.i) * longint'(r.q) + (longint'(1) << (SQ_SHIFT - 1))) >>> SQ_SHIFT;
        sq_im_high[pol] |= i_tap_valid && tap_lane_on[lane] && (wide > SQ_HIGH);
      end
    end
  end

  // second squaring
  logic [1:0] z_re_high;
  logic [1:0] z_re_low;
  logic [1:0] z_im_high;
  logic [1:0] z_im_low;

  always_comb begin
    z_re_high = '0;
    z_re_low  = '0;
    z_im_high = '0;
    z_im_low  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < 2; pol++) begin
        int     index;
        longint u_re;
        longint u_im;
        longint sum;
        longint diff;
        longint z_re;
        longint z_im;
        index = pol * LANES + lane;
        u_re = longint'($signed(sq_r[index*2*SQ_W+:SQ_W]));
        u_im = longint'($signed(sq_r[index*2*SQ_W+SQ_W+:SQ_W]));
        sum = longint'($signed(sd_r[index*2*(SQ_W+1)+:SQ_W+1]));
        diff = longint'($signed(sd_r[index*2*(SQ_W+1)+SQ_W+1+:SQ_W+1]));
        z_re = (sum * diff + (longint'(1) << (Z_SHIFT - 1))) >>> Z_SHIFT;
        z_im = (2 * u_re * u_im + (longint'(1) << (Z_SHIFT - 1))) >>> Z_SHIFT;
        z_re_high[pol] |= sq_valid_r && (z_re > Z_HIGH);
        z_re_low[pol]  |= sq_valid_r && (z_re < Z_LOW);
        z_im_high[pol] |= sq_valid_r && (z_im > Z_HIGH);
        z_im_low[pol]  |= sq_valid_r && (z_im < Z_LOW);
      end
    end
  end

  c_x_sq_im_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sq_im_high[0]);
  c_y_sq_im_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sq_im_high[1]);
  c_x_z_re_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_re_high[0]);
  c_y_z_re_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_re_high[1]);
  c_x_z_re_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_re_low[0]);
  c_y_z_re_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_re_low[1]);
  c_x_z_im_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_im_high[0]);
  c_y_z_im_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_im_high[1]);
  c_x_z_im_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_im_low[0]);
  c_y_z_im_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) z_im_low[1]);

endmodule

module tb_cpe_pow4_sat_cover
  import bcr_pkg::*;
(
    input logic                          i_clk,
    input logic signed [2*SYM_W+1:0]     sq_im,
    input logic signed [  2*SQ_W+1:0]    z_re,
    input logic signed [  2*SQ_W+1:0]    z_im
);

  localparam longint SQ_HIGH = (longint'(1) << (SQ_W - 1)) - 1;
  localparam longint Z_HIGH = (longint'(1) << (Z_W - 1)) - 1;
  localparam longint Z_LOW = -(longint'(1) << (Z_W - 1));

  c_sq_im_high :
  cover property (@(posedge i_clk) longint'(sq_im) > SQ_HIGH);
  c_z_re_high :
  cover property (@(posedge i_clk) longint'(z_re) > Z_HIGH);
  c_z_re_low :
  cover property (@(posedge i_clk) longint'(z_re) < Z_LOW);
  c_z_im_high :
  cover property (@(posedge i_clk) longint'(z_im) > Z_HIGH);
  c_z_im_low :
  cover property (@(posedge i_clk) longint'(z_im) < Z_LOW);

endmodule

module tb_rot_sat_cover
  import bcr_pkg::*;
(
    input logic                          i_clk,
    input logic signed [SYM_W+LUT_W:0]   re_sum,
    input logic signed [SYM_W+LUT_W:0]   im_sum
);

  c_re_high :
  cover property (@(posedge i_clk) (longint'(re_sum) >>> ROT_SHIFT) > longint'(SYM_MAX));
  c_re_low :
  cover property (@(posedge i_clk) (longint'(re_sum) >>> ROT_SHIFT) < longint'(SYM_MIN));
  c_im_high :
  cover property (@(posedge i_clk) (longint'(im_sum) >>> ROT_SHIFT) > longint'(SYM_MAX));
  c_im_low :
  cover property (@(posedge i_clk) (longint'(im_sum) >>> ROT_SHIFT) < longint'(SYM_MIN));

endmodule

bind bcr_pow4 tb_pow4_sat_cover u_sat_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_tap_valid(i_tap_valid),
    .i_tap_data (i_tap_data),
    .tap_lane_on(tap_lane_on),
    .sq_valid_r (sq_valid_r),
    .sq_r       (sq_r),
    .sd_r       (sd_r)
);

bind bcr_cpe_pow4 tb_cpe_pow4_sat_cover u_sat_cover (
    .i_clk(i_clk),
    .sq_im(sq_im),
    .z_re (z_re),
    .z_im (z_im)
);

bind bcr_nco_rot tb_rot_sat_cover u_sat_cover (
    .i_clk (i_clk),
    .re_sum(re_sum),
    .im_sum(im_sum)
);
