module bcr_xcorr_acc #(
    parameter int W = 36
) (
    input logic i_clk,

    input logic         i_add,
    input logic         i_clear,
    input logic [W-1:0] i_sum,
    input logic [W-1:0] i_carry,

    output logic [W-1:0] o_acc_next,
    output logic [W-1:0] o_acc
);

  logic [W-1:0] acc_r;
  logic [W-1:0] base;
  logic [W-1:0] add_sum;
  logic [W-1:0] add_carry;
  logic [W-1:0] csa_sum;
  logic [W-1:0] csa_carry;

  assign base       = i_clear ? '0 : acc_r;
  assign add_sum    = i_add ? i_sum : '0;
  assign add_carry  = i_add ? i_carry : '0;

  // one compressor level, then the only carry-propagate add
  assign csa_sum    = base ^ add_sum ^ add_carry;
  assign csa_carry  = W'({(base & add_sum) | (base & add_carry) | (add_sum & add_carry), 1'b0});
  assign o_acc_next = csa_sum + csa_carry;

  always_ff @(posedge i_clk) begin
    if (i_add || i_clear) begin
      acc_r <= o_acc_next;
    end
  end

  assign o_acc = acc_r;

endmodule
