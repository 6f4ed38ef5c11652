module bcr_solve_dot #(
    parameter int A1_W    = 24,
    parameter int B1_W    = 35,
    parameter int A2_W    = 24,
    parameter int B2_W    = 35,
    parameter int C_W     = 77,
    parameter int OUT_W   = 77,
    parameter int A_CHUNK = 24,
    parameter int B_CHUNK = 12,
    parameter int SPLIT   = 38
) (
    input  logic                    i_clk,
    input  logic signed [ A1_W-1:0] i_a1,
    input  logic        [ B1_W-1:0] i_b1,
    input  logic signed [ A2_W-1:0] i_a2,
    input  logic        [ B2_W-1:0] i_b2,
    input  logic signed [  C_W-1:0] i_c,
    output logic signed [OUT_W-1:0] o_sum
);

  localparam int NA1 = (A1_W + A_CHUNK - 1) / A_CHUNK;
  localparam int NB1 = (B1_W + B_CHUNK - 1) / B_CHUNK;
  localparam int NA2 = (A2_W + A_CHUNK - 1) / A_CHUNK;
  localparam int NB2 = (B2_W + B_CHUNK - 1) / B_CHUNK;
  localparam int PROD_CNT = NA1 * NB1 + NA2 * NB2;
  localparam int P_W = A_CHUNK + B_CHUNK + 2;
  localparam int LOW_W = SPLIT + $clog2(PROD_CNT + 2);
  localparam int HIGH_W = OUT_W - SPLIT;

  typedef logic signed [P_W-1:0] prod_t;

  // operands cut into chunks, the top chunk of a signed operand kept signed
  logic signed [NA1*A_CHUNK-1:0] a1_ext;
  logic signed [NA2*A_CHUNK-1:0] a2_ext;
  logic        [NB1*B_CHUNK-1:0] b1_ext;
  logic        [NB2*B_CHUNK-1:0] b2_ext;

  assign a1_ext = (NA1 * A_CHUNK)'(i_a1);
  assign a2_ext = (NA2 * A_CHUNK)'(i_a2);
  assign b1_ext = (NB1 * B_CHUNK)'(i_b1);
  assign b2_ext = (NB2 * B_CHUNK)'(i_b2);

  function automatic logic signed [A_CHUNK:0] a_part(input logic [A_CHUNK-1:0] bits,
                                                     input logic top);
    return top ? {bits[A_CHUNK-1], bits} : {1'b0, bits};
  endfunction

  // chunk products
  prod_t prod1_r[NA1][NB1];
  prod_t prod2_r[NA2][NB2];
  logic signed [C_W-1:0] c_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NA1; i++) begin
      for (int j = 0; j < NB1; j++) begin
        prod1_r[i][j] <= prod_t'(a_part(a1_ext[i*A_CHUNK+:A_CHUNK], i == NA1 - 1)) *
            prod_t'($signed({1'b0, b1_ext[j*B_CHUNK+:B_CHUNK]}));
      end
    end
    for (int i = 0; i < NA2; i++) begin
      for (int j = 0; j < NB2; j++) begin
        prod2_r[i][j] <= prod_t'(a_part(a2_ext[i*A_CHUNK+:A_CHUNK], i == NA2 - 1)) *
            prod_t'($signed({1'b0, b2_ext[j*B_CHUNK+:B_CHUNK]}));
      end
    end
    c_r <= i_c;
  end

  // low and high halves summed apart
  logic        [ LOW_W-1:0] low;
  logic        [HIGH_W-1:0] high;
  logic        [ LOW_W-1:0] low_r;
  logic        [HIGH_W-1:0] high_r;
  logic signed [ OUT_W-1:0] term;

  always_comb begin
    term = OUT_W'(c_r);
    low  = LOW_W'(term[SPLIT-1:0]);
    high = HIGH_W'(term >>> SPLIT);
    for (int i = 0; i < NA1; i++) begin
      for (int j = 0; j < NB1; j++) begin
        term = OUT_W'(prod1_r[i][j]) <<< (i * A_CHUNK + j * B_CHUNK);
        low  = low + LOW_W'(term[SPLIT-1:0]);
        high = high + HIGH_W'(term >>> SPLIT);
      end
    end
    for (int i = 0; i < NA2; i++) begin
      for (int j = 0; j < NB2; j++) begin
        term = OUT_W'(prod2_r[i][j]) <<< (i * A_CHUNK + j * B_CHUNK);
        low  = low + LOW_W'(term[SPLIT-1:0]);
        high = high + HIGH_W'(term >>> SPLIT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    low_r  <= low;
    high_r <= high;
  end

  // carry of the low half into the high half
  assign o_sum = {high_r + HIGH_W'(low_r >> SPLIT), low_r[SPLIT-1:0]};

  // checks
  initial begin
    assert (SPLIT > 0 && SPLIT < OUT_W && C_W <= OUT_W)
    else $error("bcr_solve_dot: bad split %0d of %0d bits", SPLIT, OUT_W);
  end

endmodule
