module bcr_tr_detect_energy
  import bcr_tr_pkg::*;
#(
    parameter int STAGES = 4
) (
    input  logic               i_clk,
    input  logic [TR_ES_W-1:0] i_e     [TR_SPB + 2 * TR_D - 2],
    output logic [ TR_E_W-1:0] o_energy[               TR_SPB]
);

  localparam int REACH = TR_SPB + 2 * TR_D - 2;
  localparam int LEVELS = $clog2(TR_D);
  localparam int PER_STAGE = 2;
  localparam int INNER = (LEVELS - 1) / PER_STAGE + 1;

  // Level j holds the sum of 2^j samples two apart, from each start m on, and is built from two
  // sums of level j-1 that start 2^j samples apart. Every candidate shares them.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = REACH - 2 * ((1 << level) - 1);
    localparam int SUM_W = TR_ES_W + level;
    logic [SUM_W-1:0] sums[COUNT];

    if (level == 0) begin : g_in
      assign sums = i_e;
    end else begin : g_add
      localparam int OFFSET = 1 << level;
      logic [SUM_W-1:0] next[COUNT];

      always_comb begin
        for (int start = 0; start < COUNT; start++) begin
          next[start] = SUM_W'(g_level[level-1].sums[start])
              + SUM_W'(g_level[level-1].sums[start+OFFSET]);
        end
      end

      if (level % PER_STAGE == 0 || level == LEVELS) begin : g_reg
        always_ff @(posedge i_clk) begin
          sums <= next;
        end
      end else begin : g_comb
        assign sums = next;
      end
    end
  end

  // align with the metric
  for (genvar stage = 0; stage <= STAGES - INNER; stage++) begin : g_delay
    logic [TR_E_W-1:0] energy[TR_SPB];

    if (stage == 0) begin : g_first
      assign energy = g_level[LEVELS].sums;
    end else begin : g_reg
      always_ff @(posedge i_clk) begin
        energy <= g_delay[stage-1].energy;
      end
    end
  end

  assign o_energy = g_delay[STAGES-INNER].energy;

  if ((1 << LEVELS) != TR_D || INNER > STAGES) begin : g_bad_d
    $error(
        "bcr_tr_detect_energy: D %0d is not a power of two or needs over %0d stages", TR_D, STAGES
    );
  end

endmodule
