module bcr_side_pipe #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [WIDTH-1:0] i_side,

    // stage k holds the input of k + 1 cycles ago
    output logic [DEPTH-1:0]            o_valid,
    output logic [DEPTH-1:0][WIDTH-1:0] o_side
);

  logic [DEPTH-1:0]            valid_r;
  logic [DEPTH-1:0][WIDTH-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= i_side;
    for (int stage = 1; stage < DEPTH; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  assign o_valid = valid_r;
  assign o_side  = side_r;

  // checks
  initial begin
    assert (DEPTH >= 2)
    else $error("bcr_side_pipe: DEPTH must be at least 2");
  end

endmodule
