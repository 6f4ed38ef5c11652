module bcr_tr_detect_square
  import bcr_tr_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [  TR_C_W-1:0] i_re,
    input  logic signed [  TR_C_W-1:0] i_im,
    output logic        [TR_MET_W-1:0] o_p
);

  localparam int LOW = TR_C_W / 2;
  localparam int HIGH = TR_C_W - LOW;
  localparam int HH_W = 2 * HIGH;
  localparam int HL_W = HIGH + LOW + 1;
  localparam int LL_W = 2 * LOW;
  localparam int SUM_W = TR_MET_W + 2;

  typedef logic signed [HIGH-1:0] high_t;
  typedef logic signed [LOW:0] low_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // x = h 2^LOW + l with l unsigned, so x^2 = h^2 2^(2 LOW) + 2 h l 2^LOW + l^2
  logic signed [HH_W-1:0] hh_r[2];
  logic signed [HL_W-1:0] hl_r[2];
  logic        [LL_W-1:0] ll_r[2];

  always_ff @(posedge i_clk) begin
    hh_r[0] <= high_t'(i_re[TR_C_W-1:LOW]) * high_t'(i_re[TR_C_W-1:LOW]);
    hl_r[0] <= high_t'(i_re[TR_C_W-1:LOW]) * low_t'({1'b0, i_re[LOW-1:0]});
    ll_r[0] <= i_re[LOW-1:0] * i_re[LOW-1:0];
    hh_r[1] <= high_t'(i_im[TR_C_W-1:LOW]) * high_t'(i_im[TR_C_W-1:LOW]);
    hl_r[1] <= high_t'(i_im[TR_C_W-1:LOW]) * low_t'({1'b0, i_im[LOW-1:0]});
    ll_r[1] <= i_im[LOW-1:0] * i_im[LOW-1:0];
  end

  sum_t total;

  always_comb begin
    total = '0;
    for (int part = 0; part < 2; part++) begin
      total += (sum_t'(hh_r[part]) <<< (2 * LOW)) + (sum_t'(hl_r[part]) <<< (LOW + 1))
          + sum_t'({1'b0, ll_r[part]});
    end
  end

  always_ff @(posedge i_clk) begin
    o_p <= TR_MET_W'(total);
  end

  // assertions
  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  // a plain clocked expression, which the proofs of the correlation can read
  a_fits :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r
      || (total >= 0 && total < (sum_t'(1) <<< TR_MET_W)));

endmodule
