module bcr_eq_acc_check
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int KIND = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_add,
    input logic i_clear,
    input logic [63:0] i_sum,
    input logic [63:0] i_carry
);

  // widths, bound of one beat and beats of one sum for each kind of accumulator
  localparam longint SQUARE_MAX = longint'(1) << (2 * SYM_W - 2);
  localparam longint LAG_TERM_MAX = 4 * (2 * (SYM_MAX + 1)) * (SYM_MAX + 1);
  localparam longint C0_TERM_MAX = 2 * 4 * SQUARE_MAX;

  localparam int W = (KIND == 0) ? max2(R_W, P_W) : (KIND == 1) ? ET_W
                   : (KIND == 2) ? FOE_ACC_W : FOE_C0_W;
  localparam longint BEAT_MAX = (KIND == 0) ? LANES * SQUARE_MAX
                              : (KIND == 1) ? 2 * LANES * SQUARE_MAX
                              : (KIND == 2) ? LANES * LAG_TERM_MAX : LANES * C0_TERM_MAX;
  localparam int BEATS = (KIND == 1) ? 2 * TB_MAX : TB_MAX;

  logic [W-1:0] acc_next;
  logic [W-1:0] acc;

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  bcr_xcorr_acc #(
      .W(W)
  ) u_dut (
      .i_clk     (i_clk),
      .i_add     (i_add),
      .i_clear   (i_add && i_clear),
      .i_sum     (i_sum[W-1:0]),
      .i_carry   (i_carry[W-1:0]),
      .o_acc_next(acc_next),
      .o_acc     (acc)
  );

  bcr_eq_acc_sva #(
      .W       (W),
      .BEAT_MAX(BEAT_MAX),
      .BEATS   (BEATS),
      .UNSIGNED(KIND == 3)
  ) u_sva (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_add     (i_add),
      .i_clear   (i_add && i_clear),
      .i_sum     (i_sum[W-1:0]),
      .i_carry   (i_carry[W-1:0]),
      .i_acc     (acc),
      .i_acc_next(acc_next)
  );

endmodule
