package tb_common_pkg;

  // widest hex word of a vector file, a beat with a spare digit
  localparam int HEX_W = bcr_pkg::BEAT_W + 4;

  // vector files
  function automatic void vector_fail(input string name, input string msg);
    $display("FAIL %s %s", name, msg);
    $fatal(1, "testbench setup failed");
  endfunction

  function automatic int vector_open(input string name, input string build, input string file);
    int fd;
    fd = $fopen({build, "/", file}, "r");
    if (fd == 0) begin
      vector_fail(name, $sformatf("cannot open %s/%s", build, file));
    end
    return fd;
  endfunction

  function automatic bit is_space(input byte c);
    return c == " " || c == "\t" || c == "\n" || c == 8'd13;
  endfunction

  function automatic void split(input string line, output string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line.getc(i))) begin
        if (start >= 0) begin
          words.push_back(line.substr(start, i - 1));
        end
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  // next line that is neither blank nor a comment, zero at the end of the file
  function automatic bit next_line(input int fd, inout int line_no, output string line);
    int i;
    forever begin
      line = "";
      if ($fgets(line, fd) == 0) begin
        return 0;
      end
      line_no++;
      i = 0;
      while (i < line.len() && is_space(
          line.getc(i)
      )) begin
        i++;
      end
      if (i < line.len() && line.getc(i) != "#") begin
        return 1;
      end
    end
  endfunction

  function automatic bit next_words(input int fd, inout int line_no, output string words[$]);
    string line;
    if (!next_line(fd, line_no, line)) begin
      words.delete();
      return 0;
    end
    split(line, words);
    return 1;
  endfunction

  // nine digits at most, so the value fits an int
  function automatic bit is_dec(input string word);
    if (word.len() == 0 || word.len() > 9) return 0;
    for (int i = 0; i < word.len(); i++) begin
      if (word.getc(i) < "0" || word.getc(i) > "9") return 0;
    end
    return 1;
  endfunction

  function automatic bit is_bit(input string word);
    return word == "0" || word == "1";
  endfunction

  // hex of at most width bits, leading zeros aside
  function automatic bit is_hex(input string word, input int width);
    int digits;
    if (word.len() == 0) return 0;
    digits = 0;
    for (int i = 0; i < word.len(); i++) begin
      byte c;
      c = word.getc(i);
      if (!((c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F"))) begin
        return 0;
      end
      if (digits > 0 || c != "0") digits++;
    end
    return digits <= (width + 3) / 4;
  endfunction

  function automatic logic [HEX_W-1:0] hex_value(input string word);
    logic [HEX_W-1:0] value;
    value = '0;
    void'($sscanf(word, "%h", value));
    return value;
  endfunction

  // a file that holds one number from low to high
  function automatic int read_number(input string name, input string build, input string file,
                                     input int low, input int high);
    int fd;
    int line_no;
    int value;
    string words[$];
    fd = vector_open(name, build, file);
    line_no = 0;
    if (!next_words(fd, line_no, words) || words.size() != 1 || !is_dec(words[0])) begin
      vector_fail(name, $sformatf("%s cannot be read", file));
    end
    value = words[0].atoi();
    if (value < low || value > high) begin
      vector_fail(name, $sformatf("%s: %0d is out of range", file, value));
    end
    $fclose(fd);
    return value;
  endfunction

  // A file of lines that each begin with a cycle, rising from line to line, read one line ahead
  // of the run. A line that cannot be read stops the test.
  class cycle_file;
    string name;
    string file;
    int fd;
    int line = 0;
    bit more = 0;
    int cycle = -1;
    string words[$];

    function new(input string name, input string build, input string file);
      this.name = name;
      this.file = file;
      fd = vector_open(name, build, file);
    endfunction

    function void fail();
      vector_fail(name, $sformatf("%s line %0d cannot be read", file, line));
    endfunction

    // the next line, which must hold the given number of words
    function void next(input int fields);
      int prev;
      prev = more ? cycle : -1;
      more = next_words(fd, line, words);
      if (!more) return;
      if (words.size() != fields || !is_dec(words[0])) begin
        fail();
      end
      cycle = words[0].atoi();
      if (cycle <= prev) begin
        vector_fail(name, $sformatf("%s line %0d: cycle %0d not after %0d", file, line, cycle, prev
                    ));
      end
    endfunction
  endclass

  // apb accesses
  typedef struct {
    int cycle;
    bit at_end;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit err;
    bit rdata_any;
    logic [31:0] rdata;
    int line;
  } apb_op_t;

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } apb_req_t;

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  // Lines of: cycle write addr data pslverr rdata|x [strb], cycles rising. A line that cannot
  // be read stops the test.
  function automatic void read_apb(input string name, input string build, input string file,
                                   ref apb_op_t ops[$]);
    int fd;
    int line_no;
    int prev;
    string words[$];
    apb_op_t op;
    bit readable;
    fd = vector_open(name, build, file);
    line_no = 0;
    prev = -1;
    while (next_words(
        fd, line_no, words
    )) begin
      readable = (words.size() == 6 || words.size() == 7) && is_dec(words[0]) && is_bit(words[1]);
      readable = readable && is_hex(words[2], 12) && is_hex(words[3], 32) && is_bit(words[4]);
      readable = readable && (words[5] == "x" || is_hex(words[5], 32));
      readable = readable && (words.size() == 6 || is_hex(words[6], 4));
      if (!readable) begin
        vector_fail(name, $sformatf("%s line %0d cannot be read", file, line_no));
      end
      op.line = line_no;
      op.cycle = words[0].atoi();
      op.at_end = 0;
      op.write = words[1] == "1";
      op.addr = 12'(hex_value(words[2]));
      op.data = 32'(hex_value(words[3]));
      op.err = words[4] == "1";
      op.rdata_any = words[5] == "x";
      op.rdata = op.rdata_any ? '0 : 32'(hex_value(words[5]));
      op.strb = (words.size() == 7) ? 4'(hex_value(words[6])) : (op.write ? 4'hf : 4'h0);
      if (op.cycle <= prev) begin
        vector_fail(name, $sformatf(
                    "%s line %0d: cycle %0d not after %0d", file, line_no, op.cycle, prev));
      end
      prev = op.cycle;
      ops.push_back(op);
    end
    $fclose(fd);
  endfunction

  // The requester runs one access at a time. The testbench calls sample() with the responses
  // that the clock edge ends and then drive() for the cycle that it begins, and drives the
  // returned request with nonblocking assignments. Errors and checks are left in errors[$] and
  // checks for the testbench to report under its own block.
  class apb_requester;
    string file;
    apb_op_t ops[$];
    int next = 0;
    apb_phase_e phase = APB_IDLE;
    int waited = 0;
    bit reported = 0;
    bit reset_seen = 0;
    apb_req_t req = '0;

    // wait states allowed in the table range, and how long an access may wait at all
    logic [11:0] table_first = 12'hfff;
    logic [11:0] table_last = 12'h000;
    int table_wait = 0;
    bit table_writes_only = 0;
    int wait_max = 64;

    // a start later than the line's cycle is an error, unless late_ok
    bit late_ok = 0;

    // with reset_ok, an access that sees a reset may wait up to wait_max
    bit reset_ok = 0;

    // with hold_idle, the request fields keep their values between accesses
    bit hold_idle = 0;

    // results of the last sample
    string errors[$];
    int unsigned checks = 0;
    bit done = 0;
    apb_op_t done_op;

    function new(input string file);
      this.file = file;
    endfunction

    function string text(input apb_op_t op);
      string source;
      source = (op.line > 0) ? $sformatf("%s line %0d", file, op.line) : "counter check";
      return $sformatf("%s (%s 0x%03h)", source, op.write ? "write" : "read", op.addr);
    endfunction

    function bit idle();
      return next >= ops.size() && phase == APB_IDLE;
    endfunction

    function int left();
      return ops.size() - next;
    endfunction

    function void sample (input int cycle, input logic rst_n, input logic pready,
                          input logic [31:0] prdata, input logic pslverr);
      apb_op_t op;
      int limit;
      done = 0;
      if (phase == APB_SETUP) begin
        phase = APB_ACCESS;
        return;
      end
      if (phase != APB_ACCESS) begin
        return;
      end
      op = ops[next];
      if (!rst_n) begin
        reset_seen = 1;
      end
      limit = (op.addr >= table_first && op.addr <= table_last && (op.write || !table_writes_only))
          ? table_wait : 0;
      if (pready !== 1'b1) begin
        waited++;
        if (!reported && (waited > wait_max || (waited > limit && !(reset_ok && reset_seen)))) begin
          errors.push_back($sformatf(
                           "cycle %0d: %s, o_pready low for %0d cycles", cycle, text(op), waited));
          reported = 1;
        end
        if (waited > wait_max) begin
          phase = APB_IDLE;
          next++;
        end
        return;
      end
      checks++;
      if (pslverr !== op.err) begin
        errors.push_back(
            $sformatf("cycle %0d: %s pslverr %b, expected %b", cycle, text(op), pslverr, op.err));
      end
      if (!op.write && !op.rdata_any && prdata !== op.rdata) begin
        errors.push_back(
            $sformatf(
            "cycle %0d: %s read 0x%08h, expected 0x%08h", cycle, text(op), prdata, op.rdata));
      end
      done = 1;
      done_op = op;
      phase = APB_IDLE;
      next++;
    endfunction

    // the request of the coming cycle, where end_ready lets the accesses marked at_end start
    function apb_req_t drive(input int cycle, input logic rst_n, input bit end_ready);
      apb_op_t op;
      bit start;
      if (phase == APB_ACCESS) begin
        req.penable = 1'b1;
        return req;
      end
      start = 0;
      if (phase == APB_IDLE && next < ops.size()) begin
        op = ops[next];
        start = op.at_end ? end_ready : (cycle >= op.cycle);
      end
      if (!start) begin
        req.psel = 1'b0;
        req.penable = 1'b0;
        if (!hold_idle) begin
          req.pwrite = 1'b0;
          req.paddr  = '0;
          req.pwdata = '0;
          req.pstrb  = '0;
        end
        return req;
      end

      // the model fixed the access phase, so a late start makes its expected values void
      if (!late_ok && !op.at_end && op.cycle < cycle) begin
        errors.push_back(
            $sformatf("cycle %0d: %s could not start in its cycle %0d", cycle, text(op), op.cycle));
      end
      req.psel = 1'b1;
      req.penable = 1'b0;
      req.pwrite = op.write;
      req.paddr = op.addr;
      req.pwdata = op.write ? op.data : '0;
      req.pstrb = op.strb;
      req.pprot = '0;
      phase = APB_SETUP;
      waited = 0;
      reported = 0;
      reset_seen = !rst_n;
      return req;
    endfunction

  endclass

endpackage
