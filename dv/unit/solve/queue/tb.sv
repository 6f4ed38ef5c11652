module tb;

  localparam int WIDTH = 40;
  localparam int DEPTH = 64;
  localparam int SMALL_DEPTH = 8;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int SMALL_PTR_W = $clog2(SMALL_DEPTH);
  localparam int CYCLES = 40000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // the RAM-backed queue and the flop queue, each against a list of its own
  logic                 push;
  logic [    WIDTH-1:0] data;
  logic                 pop;
  logic                 valid;
  logic [    WIDTH-1:0] head;
  logic                 next_valid;
  logic [    WIDTH-1:0] next;
  logic [      PTR_W:0] count;

  logic                 small_push;
  logic                 small_pop;
  logic [    WIDTH-1:0] small_head;
  logic [SMALL_PTR_W:0] small_count;

  bcr_solve_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push      (push),
      .i_data      (data),
      .i_pop       (pop),
      .o_valid     (valid),
      .o_data      (head),
      .o_next_valid(next_valid),
      .o_next      (next),
      .o_count     (count)
  );

  bcr_solve_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(SMALL_DEPTH)
  ) u_small (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (small_push),
      .i_data (data),
      .i_pop  (small_pop),
      .o_head (small_head),
      .o_count(small_count)
  );

  string name;
  int seed;
  int checks;
  int failures;
  int cycle;
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] small_model[$];
  int max_count;
  int pops;
  int state;
  int hidden;

  // own generator, so that both simulators draw the same stimulus
  function automatic int draw(input int range_size);
    state = state * 1103515245 + 12345;
    return ((state >>> 8) & 32'h7fffff) % range_size;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("FAIL %s %s (cycle %0d)", name, what, cycle);
      $error("%s", what);
    end
  endtask

  initial begin
    int push_pct;
    int pop_pct;
    if (!$value$plusargs("name=%s", name)) name = "queue";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = seed;
    checks = 0;
    failures = 0;
    max_count = 0;
    pops = 0;
    hidden = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    small_push = 1'b0;
    small_pop = 1'b0;
    data = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of filling, draining and balance
      if (cycle % 2000 == 0) begin
        push_pct = 10 + draw(85);
        pop_pct  = 10 + draw(85);
      end
      @(negedge clk);

      // outputs of this cycle against the lists
      check(!valid || model.size() > 0, "valid without an entry");
      hidden = (model.size() > 0 && !valid) ? hidden + 1 : 0;
      check(hidden <= 2, "an entry waits more than two cycles for the output");
      if (valid) begin
        check(head == model[0], $sformatf("head %h, expected %h", head, model[0]));
      end
      if (next_valid) begin
        check(model.size() > 1 && next == model[1], "next entry");
      end
      check(int'(count) == model.size(), $sformatf("count %0d, expected %0d", count, model.size()));
      if (small_count != '0) begin
        check(small_head == small_model[0], "flop queue head");
      end
      check(int'(small_count) == small_model.size(), "flop queue count");

      // stimulus of the next cycle
      pop = valid && (draw(100) < pop_pct);
      push = (int'(count) - int'(pop) < DEPTH) && (draw(100) < push_pct);
      small_pop = (small_count != '0) && (draw(100) < pop_pct);
      small_push = (int'(small_count) - int'(small_pop) < SMALL_DEPTH) && (draw(100) < push_pct);
      data = {draw(1 << 20), draw(1 << 20)};
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) model.push_back(data);
      if (small_pop) void'(small_model.pop_front());
      if (small_push) small_model.push_back(data);
      if (model.size() > max_count) max_count = model.size();
    end
    @(negedge clk);
    push = 1'b0;
    pop = 1'b0;
    small_push = 1'b0;
    small_pop = 1'b0;
    check(pops > CYCLES / 10 && max_count == DEPTH, $sformatf(
          "stimulus too weak: %0d pops, up to %0d entries", pops, max_count));
    $display("queue %s: %0d pops, up to %0d entries", name, pops, max_count);
    if (failures == 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s %0d errors", name, failures);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
