module bcr_eq_taps
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input gj_out_t             i_gj,
    input p_set_t              i_p,
    input logic     [ET_W-1:0] i_et,
    input logic [EQ_THR_W-1:0] i_thr,

    output logic                 o_valid,
    output tap_set_t             o_taps,
    output logic                 o_fit_ok,
    output logic [QUAL_EQ_W-1:0] o_quality
);

  `include "standin.svh"

  string mode;
  int unsigned state;
  int remaining;
  logic pending;
  logic [31:0] word_a;
  logic [31:0] word_b;
  logic [31:0] word_c;
  logic [ET_W-1:0] et;

  initial begin
    if (!$value$plusargs("lat=%s", mode)) begin
      mode = "rand";
    end
    if (!$value$plusargs("seed=%d", state)) begin
      state = 1;
    end
    state = state ^ 32'h0007_a95e;
  end

  // the set from X(0, 0), P(0) and the threshold; fit and quality from E_t bits 0 and 16:1
  task automatic finish();
    if (word_a != 32'(unsigned'(i_gj.x[0][0])) || word_b != 32'(unsigned'(i_p[0]))
        || word_c != 32'(i_thr) || et != i_et) begin
      $display("FAIL taps stand-in: inputs changed before the result");
      $error("taps inputs not held");
    end
    o_valid <= 1'b1;
    o_taps <= standin_set(word_a, word_b, word_c);
    o_fit_ok <= et[0];
    o_quality <= et[16:1];
  endtask

  always @(posedge i_clk) begin
    o_valid <= 1'b0;
    if (!i_rst_n) begin
      pending <= 1'b0;
    end else if (i_valid) begin
      remaining = standin_latency(W_LAT - 1, mode, state);
      word_a = 32'(unsigned'(i_gj.x[0][0]));
      word_b = 32'(unsigned'(i_p[0]));
      word_c = 32'(i_thr);
      et = i_et;
      if (remaining == 1) begin
        finish();
      end else begin
        pending <= 1'b1;
        remaining = remaining - 1;
      end
    end else if (pending) begin
      if (remaining == 1) begin
        finish();
        pending <= 1'b0;
      end
      remaining = remaining - 1;
    end
  end

endmodule
