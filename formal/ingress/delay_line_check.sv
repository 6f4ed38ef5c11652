module bcr_delay_line_check #(
    parameter int WIDTH = 4,
    parameter int DELAY = 6,
    parameter int BANK_DEPTH = 128,
    parameter bit OUTPUT_REG = 1'b0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data
);

  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  bcr_delay_line #(
      .WIDTH     (WIDTH),
      .DELAY     (DELAY),
      .BANK_DEPTH(BANK_DEPTH),
      .OUTPUT_REG(OUTPUT_REG)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (i_data),
      .o_valid(out_valid),
      .o_data (out_data)
  );

  bcr_delay_line_sva #(
      .WIDTH(WIDTH),
      .DELAY(DELAY)
  ) u_sva (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (i_data),
      .o_valid(out_valid),
      .o_data (out_data)
  );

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

endmodule
