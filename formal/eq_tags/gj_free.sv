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

  localparam int AGE_W = $clog2(GJ_LAT + 1);

  // The result answers after a free number of cycles, 1 to GJ_LAT. Its value does not
  // matter to the tags, because the taps stand-in makes its own.
  (* anyseq *) logic answer;
  logic pending_r;
  logic [AGE_W-1:0] age_r;
  logic fire;

  assign fire = (i_valid || pending_r) && (answer || (i_valid ? (GJ_LAT == 1)
                                                      : (age_r == AGE_W'(GJ_LAT - 1))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      o_valid   <= 1'b0;
      age_r     <= '0;
    end else begin
      o_valid <= fire;
      if (fire) begin
        pending_r <= 1'b0;
      end else if (i_valid) begin
        pending_r <= 1'b1;
        age_r     <= AGE_W'(1);
      end else if (pending_r) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  assign o_gj = '0;

  logic unused_ok;
  assign unused_ok = &{1'b0, i_r, i_lambda};

endmodule
