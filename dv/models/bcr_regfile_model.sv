module bcr_regfile_model #(
    parameter int WORDS = 64,
    parameter int BITS  = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in,
    output logic [         BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[WORDS];

  // a read of the word being written returns x, as a real array may
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (raddr_in == waddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
