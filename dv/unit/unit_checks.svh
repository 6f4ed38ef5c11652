// the including testbench declares name, now, checks and errors

function automatic int pick(input int low, input int high);
  if (high <= low) return low;
  return low + int'($urandom_range(0, high - low));
endfunction

function automatic void fail(input string message);
  errors++;
  $display("FAIL %s cycle %0d: %s", name, now, message);
endfunction

function automatic void check(input logic ok, input string message);
  checks++;
  if (!ok) fail(message);
endfunction
