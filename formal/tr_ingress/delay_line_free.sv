module bcr_delay_line #(
    parameter int WIDTH = 8,
    parameter int DELAY = 8,
    parameter int BANK_DEPTH = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,

    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  // the line's outputs are left free where the proof does not read them
  (* anyseq *) logic             free_valid;
  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_valid = free_valid;
  assign o_data  = free_data;

endmodule
