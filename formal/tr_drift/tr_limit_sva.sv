module bcr_tr_limit_sva
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_rule_valid,
    input logic                       i_rule_first,
    input logic                       i_rule_found,
    input logic                       i_strong,
    input logic                       i_weak,
    input logic        [        15:0] i_pt,
    input logic        [        15:0] i_p1,
    input logic        [        15:0] i_pref,
    input logic signed [TR_PHI_W-1:0] i_phi,
    input logic signed [TR_PHI_W-1:0] i_base,
    input logic                       i_limit,
    input logic                       i_tail_valid,
    input logic                       i_push,
    input tr_phase_t                  i_entry
);

  localparam int WIDE_W = 24;
  localparam logic signed [WIDE_W-1:0] SYMBOL = WIDE_W'(1 << TR_PHI_FRAC);

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic wide_t wrap16(input wide_t value);
    return wide_t'($signed(value[15:0]));
  endfunction

  function automatic wide_t magnitude(input wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  // model of the phase rule and the drift limit, in wide integers
  wide_t phi_m;
  wide_t base_m;
  logic  lim_m;
  logic  armed_r;
  logic  armed_d_r;
  wide_t drift_m_r;
  logic  lim_m_r;

  wide_t ref_m;
  wide_t pt_w;
  wide_t p1_w;
  wide_t p2_w;
  wide_t p_m;
  wide_t raw_m;
  wide_t phi_next;
  logic  lim_next;

  always_comb begin
    ref_m = i_rule_first ? wide_t'($signed(i_pref)) : phi_m;
    pt_w  = wide_t'($signed(i_pt));
    p1_w  = wide_t'($signed(i_p1));
    p2_w  = wrap16(p1_w + wide_t'(1 << 15));
    if (i_strong) begin
      p_m = pt_w;
    end else if (magnitude(wrap16(p1_w - ref_m)) <= magnitude(wrap16(p2_w - ref_m))) begin
      p_m = p1_w;
    end else begin
      p_m = p2_w;
    end

    raw_m    = phi_m + wrap16(p_m - phi_m);
    lim_next = lim_m;
    if (!i_rule_found) begin
      phi_next = '0;
    end else if (i_rule_first) begin
      phi_next = i_weak ? ref_m : p_m;
    end else if (i_weak) begin
      phi_next = phi_m;
    end else if (raw_m < base_m - SYMBOL) begin
      phi_next = base_m - SYMBOL;
      lim_next = 1'b1;
    end else if (raw_m > base_m + SYMBOL) begin
      phi_next = base_m + SYMBOL;
      lim_next = 1'b1;
    end else begin
      phi_next = raw_m;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rule_valid) begin
      phi_m <= phi_next;
      if (i_rule_first) begin
        base_m <= phi_next;
        lim_m  <= 1'b0;
      end else begin
        lim_m <= lim_next;
      end
    end
    drift_m_r <= phi_m - base_m;
    lim_m_r   <= lim_m;
  end

  // armed from the first beat after reset on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= 1'b0;
      armed_d_r <= 1'b0;
    end else begin
      armed_r   <= armed_r || (i_rule_valid && i_rule_first);
      armed_d_r <= armed_r;
    end
  end

  // The rule stage sees a burst's first beat ahead of any other after reset. The proof
  // assumes it of its free control stream, simulation checks it.
  logic first_ok;

  assign first_ok = !i_rst_n || armed_r || !i_rule_valid || i_rule_first;

`ifdef FORMAL
  always_comb begin
    assume (first_ok);
  end
`else
  a_first_beat :
  assert property (@(posedge i_clk) first_ok);
`endif

  // the held phase is the model's, so it never wraps, and stays within one symbol of the base
  a_phase_exact :
  assert property (@(posedge i_clk) !i_rst_n || !armed_r
                   || ((wide_t'($signed(i_phi)) == phi_m) && (wide_t'($signed(i_base)) == base_m)
                       && (i_limit == lim_m)));

  a_phase_held :
  assert property (@(posedge i_clk) !i_rst_n || !armed_r
                   || ((base_m >= -wide_t'(1 << 15)) && (base_m < wide_t'(1 << 15))
                       && (phi_m >= base_m - SYMBOL) && (phi_m <= base_m + SYMBOL)));

  // every beat after the rule stage and every entry pushed carries the model's drift and flag
  a_tail_armed :
  assert property (@(posedge i_clk) !i_rst_n || !i_tail_valid || armed_r);

  a_entry_armed :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || armed_d_r);

  a_entry_drift :
  assert property (@(posedge i_clk) !i_rst_n || !i_push
                   || ((wide_t'($signed(i_entry.drift)) == drift_m_r) && (i_entry.limit == lim_m_r)));

endmodule
