module bcr_delay_line_sva #(
    parameter int WIDTH = 4,
    parameter int DELAY = 6
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             o_valid,
    input logic [WIDTH-1:0] o_data
);

  // shadow of the line
  logic [DELAY-1:0]            shadow_valid_r;
  logic [DELAY-1:0][WIDTH-1:0] shadow_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      shadow_valid_r <= {shadow_valid_r[DELAY-2:0], i_valid};
    end
    shadow_data_r <= {shadow_data_r[DELAY-2:0], i_data};
  end

  a_valid :
  assert property (@(posedge i_clk) !i_rst_n || (o_valid == shadow_valid_r[DELAY-1]));
  a_data :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || (o_data == shadow_data_r[DELAY-1]));

endmodule
