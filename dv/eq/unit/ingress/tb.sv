module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int TAG_W = $bits(rd_tag_t);
  localparam int REF_BEAT_W = $bits(ref_beat_t);
  localparam int ERRORS_MAX = 10;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic                         rst_n;
  logic                         s_tvalid;
  beat_t                        s_tdata;
  tuser_in_t                    s_tuser;
  logic                         s_tlast;
  eq_cfg_t                      cfg;
  bank_t                        bank0;
  bank_t                        bank1;
  logic      [   EQ_TS_W-1:0]   now;
  logic      [  EQ_SLOTS-1:0]   slot_free;
  logic                         desc_valid;
  eq_desc_t                     desc;
  logic                         train_valid;
  eq_train_t                    train;
  logic                         rd_en;
  logic      [ EQ_SLOT_W-1:0]   rd_slot;
  logic      [BEAT_IDX_W-1:0]   rd_beat;
  rd_tag_t                      rd_tag;
  logic                         rd_valid;
  beat_t                        rd_data;
  ref_beat_t                    rd_ref;
  rd_tag_t                      rd_tag_out;
  logic                         dl_valid;
  beat_t                        dl_data;
  eq_side_t                     dl_side;
  logic                         ev_burst_in;
  logic                         ev_framing_err;
  logic                         ev_truncated;

  bcr_eq_ingress u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_tvalid      (s_tvalid),
      .i_s_tdata       (s_tdata),
      .i_s_tuser       (s_tuser),
      .i_s_tlast       (s_tlast),
      .i_cfg           (cfg),
      .i_bank0         (bank0),
      .i_bank1         (bank1),
      .o_now           (now),
      .i_slot_free     (slot_free),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .o_train_valid   (train_valid),
      .o_train         (train),
      .i_rd_en         (rd_en),
      .i_rd_slot       (rd_slot),
      .i_rd_beat       (rd_beat),
      .i_rd_tag        (rd_tag),
      .o_rd_valid      (rd_valid),
      .o_rd_data       (rd_data),
      .o_rd_ref        (rd_ref),
      .o_rd_tag        (rd_tag_out),
      .o_dl_valid      (dl_valid),
      .o_dl_data       (dl_data),
      .o_dl_side       (dl_side),
      .o_ev_burst_in   (ev_burst_in),
      .o_ev_framing_err(ev_framing_err),
      .o_ev_truncated  (ev_truncated)
  );

  // stimulus, one entry a cycle
  int                          cycles;
  logic     [             0:0] stim_rst     [];
  logic     [             0:0] stim_valid   [];
  tuser_in_t                   stim_user    [];
  logic     [             0:0] stim_last    [];
  logic     [            31:0] stim_word    [];
  logic     [  EQ_SLOTS-1:0]   stim_free    [];
  logic     [             0:0] stim_rd_en   [];
  logic     [ EQ_SLOT_W-1:0]   stim_rd_slot [];
  logic     [BEAT_IDX_W-1:0]   stim_rd_beat [];
  logic     [     TAG_W-1:0]   stim_rd_tag  [];
  eq_cfg_t                     stim_cfg     [];
  logic     [             0:0] stim_bw_en   [];
  logic     [             0:0] stim_bw_bank [];
  int                          stim_bw_word [];
  logic     [            31:0] stim_bw_data [];

  string name;
  string build;
  int    checks;
  int    errors;
  int    watchdog;
  int    watchdog_limit;

  // symbols of a driven beat, lanes past a partial last beat's count are zero
  function automatic beat_t beat_of(input int cycle);
    beat_t                 beat;
    logic  [         31:0] hash;
    logic  [LANE_CNT_W-1:0] count;
    int                    lane;
    count = lane_count(stim_last[cycle][0], stim_user[cycle].lanes);
    beat  = '0;
    for (int sym = 0; sym < 4 * LANES; sym++) begin
      hash = stim_word[cycle] ^ (32'(sym) * 32'h9e37_79b9);
      hash = hash * 32'h85eb_ca6b;
      hash = hash ^ (hash >> 13);
      lane = (sym % (2 * LANES)) / 2;
      if (lane < int'(count)) begin
        beat[sym*SYM_W+:SYM_W] = hash[SYM_W-1:0];
      end
    end
    return beat;
  endfunction

  task automatic fail(input string reason);
    errors++;
    $display("FAIL %s %s", name, reason);
    if (errors >= ERRORS_MAX) begin
      $fatal(1, "FAIL %s too many errors", name);
    end
  endtask

  task automatic check(input string what, input longint got, input longint want, input int cycle);
    checks++;
    if (got != want) begin
      fail($sformatf("cycle %0d %s got %0h want %0h", cycle, what, got, want));
    end
  endtask

  task automatic load();
    int fd;
    int code;
    int words;
    bank_t value;
    logic [31:0] t;
    logic [31:0] m;
    logic [31:0] amp;
    logic [31:0] lambda;
    logic [31:0] thr;
    logic [31:0] bank;
    logic [31:0] bits [20];

    fd = $fopen({build, "/stim.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL %s no stim.txt", name);
    end
    code = $fscanf(fd, "%d %d", cycles, words);
    if (code != 2 || words * 32 != BANK_W) begin
      $fatal(1, "FAIL %s stim.txt header not understood", name);
    end
    stim_rst = new[cycles];
    stim_valid = new[cycles];
    stim_user = new[cycles];
    stim_last = new[cycles];
    stim_word = new[cycles];
    stim_free = new[cycles];
    stim_rd_en = new[cycles];
    stim_rd_slot = new[cycles];
    stim_rd_beat = new[cycles];
    stim_rd_tag = new[cycles];
    stim_cfg = new[cycles];
    stim_bw_en = new[cycles];
    stim_bw_bank = new[cycles];
    stim_bw_word = new[cycles];
    stim_bw_data = new[cycles];
    for (int cycle = 0; cycle < cycles; cycle++) begin
      code = $fscanf(fd, "%d %d %h %d %h %d %d %d %d %h %d %d %d %d %d %d %d %d %d %h", bits[0],
                     bits[1], bits[2], bits[3], bits[4], bits[5], bits[6], bits[7], bits[8],
                     bits[9], t, m, amp, lambda, thr, bank, bits[10], bits[11], bits[12], bits[13]);
      if (code != 20) begin
        $fatal(1, "FAIL %s stim.txt line %0d not understood", name, cycle + 2);
      end
      stim_rst[cycle] = bits[0][0];
      stim_valid[cycle] = bits[1][0];
      stim_user[cycle] = tuser_in_t'(bits[2]);
      stim_last[cycle] = bits[3][0];
      stim_word[cycle] = bits[4];
      stim_free[cycle] = EQ_SLOTS'(bits[5]);
      stim_rd_en[cycle] = bits[6][0];
      stim_rd_slot[cycle] = EQ_SLOT_W'(bits[7]);
      stim_rd_beat[cycle] = BEAT_IDX_W'(bits[8]);
      stim_rd_tag[cycle] = TAG_W'(bits[9]);
      stim_cfg[cycle].t = T_W'(t);
      stim_cfg[cycle].m = EQ_M_W'(m);
      stim_cfg[cycle].amp = AMP_W'(amp);
      stim_cfg[cycle].lambda = LAMBDA_W'(lambda);
      stim_cfg[cycle].thr = EQ_THR_W'(thr);
      stim_cfg[cycle].bank = bank[0];
      stim_bw_en[cycle] = bits[10][0];
      stim_bw_bank[cycle] = bits[11][0];
      stim_bw_word[cycle] = int'(bits[12]);
      stim_bw_data[cycle] = bits[13];
    end
    $fclose(fd);

    fd = $fopen({build, "/bank.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL %s no bank.txt", name);
    end
    code = $fscanf(fd, "%h", value);
    bank0 = value;
    code += $fscanf(fd, "%h", value);
    bank1 = value;
    if (code != 2) begin
      $fatal(1, "FAIL %s bank.txt not understood", name);
    end
    $fclose(fd);
  endtask

  task automatic drive(input int cycle);
    rst_n = stim_rst[cycle][0];
    s_tvalid = stim_valid[cycle][0];
    s_tuser = stim_user[cycle];
    s_tlast = stim_last[cycle][0];
    s_tdata = beat_of(cycle);
    slot_free = stim_free[cycle];
    rd_en = stim_rd_en[cycle][0];
    rd_slot = stim_rd_slot[cycle];
    rd_beat = stim_rd_beat[cycle];
    rd_tag = rd_tag_t'(stim_rd_tag[cycle]);
    cfg = stim_cfg[cycle];
    if (stim_bw_en[cycle][0]) begin
      if (stim_bw_bank[cycle][0]) begin
        bank1[32*stim_bw_word[cycle]+:32] = stim_bw_data[cycle];
      end else begin
        bank0[32*stim_bw_word[cycle]+:32] = stim_bw_data[cycle];
      end
    end
  endtask

  // expected outputs, one line a cycle
  task automatic compare(input int fd, input int cycle);
    int                        code;
    int                        f          [34];
    logic      [REF_BEAT_W-1:0] want_ref;
    logic      [     TAG_W-1:0] want_tag;
    beat_t                     want_beat;

    code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                   f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8], f[9], f[10], f[11],
                   f[12], f[13], f[14], f[15], f[16], f[17], f[18], f[19], f[20], f[21]);
    code += $fscanf(fd, "%d %d %d %d %d %d %d %h %h %d %d %d", f[22], f[23], f[24], f[25], f[26],
                    f[27], f[28], want_ref, want_tag, f[31], f[32], f[33]);
    if (code != 34) begin
      $fatal(1, "FAIL %s exp.txt line %0d not understood", name, cycle + 1);
    end
    if (f[0] == 0) begin
      return;
    end

    check("now", now, f[1], cycle);

    // delay line
    check("dl_valid", dl_valid, f[2], cycle);
    if (dl_valid && f[2] != 0) begin
      want_beat = beat_of(f[3]);
      checks++;
      if (dl_data !== want_beat) begin
        fail($sformatf("cycle %0d dl_data is not the beat of port cycle %0d", cycle, f[3]));
      end
      check("dl first", dl_side.first, f[4], cycle);
      check("dl last", dl_side.last, f[5], cycle);
      check("dl lanes", dl_side.lanes, f[6], cycle);
      check("dl src", dl_side.src, f[7], cycle);
      check("dl seq", dl_side.seq, f[8], cycle);
      check("dl trunc", dl_side.trunc, f[9], cycle);
    end

    // descriptor
    check("desc_valid", desc_valid, f[10], cycle);
    if (desc_valid && f[10] != 0) begin
      check("desc seq", desc.seq, f[11], cycle);
      check("desc src", desc.src, f[12], cycle);
      check("desc admitted", desc.admitted, f[13], cycle);
      check("desc slot", desc.slot, f[14], cycle);
      check("desc t", desc.cfg.t, f[15], cycle);
      check("desc m", desc.cfg.m, f[16], cycle);
      check("desc amp", desc.cfg.amp, f[17], cycle);
      check("desc lambda", desc.cfg.lambda, f[18], cycle);
      check("desc thr", desc.cfg.thr, f[19], cycle);
      check("desc bank", desc.cfg.bank, f[20], cycle);
      check("desc t_first", desc.t_first, f[21], cycle);
    end

    // training
    check("train_valid", train_valid, f[22], cycle);
    if (train_valid && f[22] != 0) begin
      check("train seq", train.seq, f[23], cycle);
      check("train slot", train.slot, f[24], cycle);
      check("train short_train", train.short_train, f[25], cycle);
      check("train short_len", train.short_len, f[26], cycle);
    end

    // store reads
    check("rd_valid", rd_valid, f[27], cycle);
    if (rd_valid && f[27] != 0) begin
      want_beat = beat_of(f[28]);
      checks += 3;
      if (rd_data !== want_beat) begin
        fail($sformatf("cycle %0d rd_data is not the beat of port cycle %0d", cycle, f[28]));
      end
      if (rd_ref !== want_ref) begin
        fail($sformatf("cycle %0d rd_ref got %0h want %0h", cycle, rd_ref, want_ref));
      end
      if (rd_tag_out !== want_tag) begin
        fail($sformatf("cycle %0d rd_tag got %0h want %0h", cycle, rd_tag_out, want_tag));
      end
    end

    // events
    check("ev_burst_in", ev_burst_in, f[31], cycle);
    check("ev_framing_err", ev_framing_err, f[32], cycle);
    check("ev_truncated", ev_truncated, f[33], cycle);
  endtask

  // cycle watchdog
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog_limit > 0 && watchdog > watchdog_limit) begin
      $display("FAIL %s watchdog after %0d cycles", name, watchdog);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int fd;

    watchdog = 0;
    watchdog_limit = 0;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tuser = '0;
    s_tlast = 1'b0;
    slot_free = '0;
    rd_en = 1'b0;
    rd_slot = '0;
    rd_beat = '0;
    rd_tag = '0;
    cfg = '0;
    if (!$value$plusargs("name=%s", name)) begin
      name = "ingress";
    end
    if (!$value$plusargs("build=%s", build)) begin
      $fatal(1, "FAIL %s no +build=", name);
    end
    load();
    watchdog_limit = cycles + 100;

    fd = $fopen({build, "/exp.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL %s no exp.txt", name);
    end
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive(cycle);
      #1;
      compare(fd, cycle);
    end
    $fclose(fd);

    if (errors == 0 && checks > 0) begin
      $display("PASS %s checks=%0d", name, checks);
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1, "FAIL");
    end
    $finish;
  end

endmodule
