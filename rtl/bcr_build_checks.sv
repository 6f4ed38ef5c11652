module bcr_build_checks
  import bcr_pkg::*;
#(
    parameter int LINE_BEATS    = 1,
    parameter int LINE_NEED     = 1,
    parameter int QUEUE_ENTRIES = 1,
    parameter int LINE_BURSTS   = 0,
    parameter int SEQUENCE_W    = 8,
    parameter int SEQUENCE_SPAN = 1
) ();

  if (LANES % GROUP != 0 || 64 % LANES != 0) begin : g_bad_lanes
    $error("LANES must divide 64 and be a multiple of 8");
  end
  if (LINE_BEATS < LINE_NEED) begin : g_bad_delay
    $error(
        "delay line of %0d beats, under the %0d that the estimate needs at the largest settings",
        LINE_BEATS,
        LINE_NEED
    );
  end
  if (QUEUE_ENTRIES < LINE_BURSTS + 1) begin : g_bad_queue
    $error("per-burst queues shallower than the bursts in the delay line");
  end
  if ((1 << SEQUENCE_W) < 2 * SEQUENCE_SPAN) begin : g_bad_seq
    $error("sequence numbers wrap inside the block");
  end

endmodule
