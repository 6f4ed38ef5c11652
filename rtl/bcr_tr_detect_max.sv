module bcr_tr_detect_max #(
    parameter int N      = 8,
    parameter int KEY_W  = 42,
    parameter int DATA_W = 8
) (
    input  logic              i_valid[N],
    input  logic [ KEY_W-1:0] i_key  [N],
    input  logic [DATA_W-1:0] i_data [N],
    output logic              o_valid,
    output logic [ KEY_W-1:0] o_key,
    output logic [DATA_W-1:0] o_data
);

  // every pair compared at once, the lower input winning on equal keys
  logic ahead[N] [N];
  logic win  [N];

  always_comb begin
    for (int a = 0; a < N; a++) begin
      ahead[a][a] = i_valid[a];
      for (int b = a + 1; b < N; b++) begin
        ahead[a][b] = i_valid[a] && (!i_valid[b] || i_key[a] >= i_key[b]);
        ahead[b][a] = i_valid[b] && (!i_valid[a] || i_key[a] < i_key[b]);
      end
    end
    for (int a = 0; a < N; a++) begin
      win[a] = 1'b1;
      for (int b = 0; b < N; b++) begin
        win[a] &= ahead[a][b];
      end
    end
  end

  always_comb begin
    o_valid = 1'b0;
    o_key   = '0;
    o_data  = '0;
    for (int a = 0; a < N; a++) begin
      o_valid |= win[a];
      o_key |= {KEY_W{win[a]}} & i_key[a];
      o_data |= {DATA_W{win[a]}} & i_data[a];
    end
  end

endmodule
