// tap set made from three words, shared by the taps stand-in and the testbench
function automatic bcr_eq_pkg::tap_set_t standin_set(input logic [31:0] a, input logic [31:0] b,
                                                     input logic [31:0] c);
  bcr_eq_pkg::tap_set_t set;
  logic [31:0] h;
  h = a ^ (b * 32'h9e37_79b1) ^ (c * 32'h85eb_ca77) ^ 32'h27d4_eb2f;
  for (int f = 0; f < bcr_eq_pkg::NTAPS_ALL; f++) begin
    h = h ^ (h << 13);
    h = h ^ (h >> 17);
    h = h ^ (h << 5);
    h = h + 32'(f);
    set[f] = h[20:9];
  end
  return set;
endfunction

// latency of a stand-in: +lat=max, +lat=min or random from +seed
function automatic int standin_latency(input int limit, input string how, inout int unsigned lcg);
  lcg = lcg * 32'd1664525 + 32'd1013904223;
  if (how == "max") begin
    return limit;
  end
  if (how == "min") begin
    return 1;
  end
  return 1 + int'((lcg >> 8) % 32'(limit));
endfunction
