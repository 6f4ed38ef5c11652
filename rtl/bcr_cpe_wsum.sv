module bcr_cpe_wsum
  import bcr_pkg::*;
#(
    parameter int TERMS = 2 * L_MAX + 1,
    parameter int PARTS = 3
) (
    input logic             i_clk,
    input zc_t  [TERMS-1:0] i_z,
    input logic [TERMS-1:0] i_take,

    // minus the sum of the taken terms, two cycles later
    output logic signed [WSUM_W-1:0] o_neg_re,
    output logic signed [WSUM_W-1:0] o_neg_im
);

  localparam int PART_TERMS = ceil_div(TERMS, PARTS);

  typedef logic signed [WSUM_W-1:0] wsum_t;

  wsum_t part_re_r[PARTS];
  wsum_t part_im_r[PARTS];

  // partial sums of the taken terms
  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PARTS; part++) begin
      wsum_t sum_re;
      wsum_t sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int term = part * PART_TERMS; term < (part + 1) * PART_TERMS; term++) begin
        if (term < TERMS && i_take[term]) begin
          sum_re = sum_re + WSUM_W'(i_z[term].i);
          sum_im = sum_im + WSUM_W'(i_z[term].q);
        end
      end
      part_re_r[part] <= sum_re;
      part_im_r[part] <= sum_im;
    end
  end

  // negated total
  always_ff @(posedge i_clk) begin
    wsum_t total_re;
    wsum_t total_im;
    total_re = '0;
    total_im = '0;
    for (int part = 0; part < PARTS; part++) begin
      total_re = total_re - part_re_r[part];
      total_im = total_im - part_im_r[part];
    end
    o_neg_re <= total_re;
    o_neg_im <= total_im;
  end

endmodule
