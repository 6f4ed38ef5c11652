module bcr_eq_gj
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input r_set_t              i_r,
    input logic [LAMBDA_W-1:0] i_lambda,

    output logic    o_valid,
    output gj_out_t o_gj
);

  `include "standin.svh"

  string mode;
  int unsigned state;
  int remaining;
  logic pending;
  gj_m_t x0;

  initial begin
    if (!$value$plusargs("lat=%s", mode)) begin
      mode = "rand";
    end
    if (!$value$plusargs("seed=%d", state)) begin
      state = 1;
    end
    state = state ^ 32'h0000_6a11;
  end

  // only X(0, 0) is used: the low bits of R(0) xor lambda
  always @(posedge i_clk) begin
    o_valid <= 1'b0;
    if (!i_rst_n) begin
      pending <= 1'b0;
      o_gj <= '0;
    end else if (i_valid) begin
      remaining = standin_latency(GJ_LAT, mode, state);
      x0 = gj_m_t'(i_r[0] ^ r_val_t'(i_lambda));
      if (remaining == 1) begin
        o_valid <= 1'b1;
        o_gj.x[0][0] <= x0;
      end else begin
        pending <= 1'b1;
        remaining = remaining - 1;
      end
    end else if (pending) begin
      if (remaining == 1) begin
        o_valid <= 1'b1;
        o_gj.x[0][0] <= x0;
        pending <= 1'b0;
      end
      remaining = remaining - 1;
    end
  end

endmodule
