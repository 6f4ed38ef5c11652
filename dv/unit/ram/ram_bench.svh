// included in the body of each RAM bench

localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
localparam int ERRORS_SHOWN = 8;

logic [WIDTH-1:0] ref_mem[DEPTH];
bit ref_written[DEPTH];
logic [WIDTH-1:0] expect_data;
bit expect_valid;
bit expect_same;
string expect_note;
int unsigned state;

// xorshift32
function automatic int unsigned next_random();
  state ^= state << 13;
  state ^= state >> 17;
  state ^= state << 5;
  return state;
endfunction

function automatic logic [WIDTH-1:0] random_word();
  logic [WIDTH+31:0] word;
  for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
    word[bit_index+:32] = next_random();
  end
  return word[WIDTH-1:0];
endfunction

function automatic logic [ADDR_W-1:0] random_addr();
  return ADDR_W'(next_random() % DEPTH);
endfunction

function automatic void clear_reference();
  o_done = 1'b0;
  o_checks = 0;
  o_same = 0;
  o_errors = 0;
  expect_valid = 1'b0;
  expect_same = 1'b0;
  for (int addr = 0; addr < DEPTH; addr++) begin
    ref_written[addr] = 1'b0;
  end
endfunction

function automatic void seed_random(input int unsigned salt);
  state = i_seed ^ salt;
  if (state == 0) state = 1;
endfunction

// compare the read launched in the cycle before
function automatic void check_read(input int cycle, input logic [WIDTH-1:0] rdata);
  if (!expect_valid) return;
  o_checks++;
  if (expect_same) o_same++;
  if (rdata !== expect_data) begin
    o_errors++;
    if (o_errors <= ERRORS_SHOWN) begin
      $display("mismatch %0dx%0d cycle %0d %s: expected %h, seen %h", DEPTH, WIDTH, cycle,
               expect_note, expect_data, rdata);
    end
  end
endfunction
