Bursa-TR microarchitecture
==========================

Bursa-TR is built from six units under ``bcr_tr_top``. bcr_tr_ingress
registers the input, counts time, checks and queues the grants, hands each
window to the detector at its span's first beat and writes every beat to the
fixed delay line. bcr_tr_detect correlates every candidate of a window with
the captured pattern and decides the burst. bcr_tr_timing forms the clock
tone of every input beat, keeps a history of it and, once a burst is decided,
turns the smoothed tone of each of its beats into a phase, a shift and a
coefficient phase. bcr_tr_interp reads the delayed beats, picks each output
beat's samples and interpolates them, and bcr_tr_egress frames the output and
sends the records. bcr_tr_regs holds the registers and counters.
``bcr_tr_pkg`` holds the parameters and types. The RAM wrappers, the delay
line, the CORDIC and the APB front end are shared with the other blocks.

::

                 +--> bcr_tr_detect (Z, C, E, peak, fine) ----+ dec
   AXI4-S in     |                                            v
   bcr_tr_ingress+--> bcr_tr_timing (tone, history, engine) --+ desc, phase queues
   (time, grants,|                                            v
    delay line)  +--> delay line ----------------------> bcr_tr_interp --> bcr_tr_egress --> AXI4-S out
   grants                                                                                    + records
   APB4 <-> bcr_tr_regs (configuration, pattern, counters, interrupt)

Pipeline and fixed delay
------------------------

Every cycle below is counted from the input port: ``cyc(b)`` is the cycle in
which input beat b is there. The budget in ``bcr_tr_pkg`` fixes when each unit
hands over, so the output timing of the interface specification holds in
every build.

.. list-table::
   :header-rows: 1

   * - hand-over
     - cycle
   * - input beat b on the beat stream (``o_beat``)
     - ``cyc(b) + 1``
   * - window start (``o_win_start`` with the grant), with beat FB on the
       beat stream
     - ``cyc(FB) + 1``
   * - decision ``dec`` of a window whose last candidate lies in beat c
     - at most ``cyc(c + TR_LOOKAHEAD) + TR_DET_PIPE``
   * - tone fields of beat b inside bcr_tr_timing
     - at most ``cyc(b + 1) + TR_TONE_PIPE``
   * - engine works on burst beat b (window sum, determinant, CORDIC, rule)
     - starts ``cyc(b) + TR_ENGINE_LAG``
   * - phase entry of burst beat b, and the descriptor with beat B, in their
       queues
     - at most ``cyc(b) + TR_ENGINE_LAG + TR_ENGINE_PIPE``
   * - delayed beat b (``o_dl_beat``)
     - ``cyc(b) + TR_DL_CYCLES``
   * - output beat j into bcr_tr_egress
     - ``cyc(g_j) + TR_DL_CYCLES + TR_INTERP_PIPE``
   * - output beat j at the port
     - ``cyc(g_j) + TR_LATENCY``

TR_ENGINE_LAG = TR_WIN_BEATS_MAX + TR_LOOKAHEAD + TR_DET_PIPE + 2 (22 in the
production build), because a burst's first beat B can lie TR_WIN_BEATS_MAX
beats before the beat of the window's last candidate, whose decision comes
TR_LOOKAHEAD + TR_DET_PIPE cycles after it. It also exceeds TR_H_MAX + 1 +
TR_TONE_PIPE, so the tone of beat b + H is there when the engine works on
beat b. Because g_0 >= B + 1, TR_DL_CYCLES = TR_ENGINE_LAG + TR_ENGINE_PIPE +
1 brings the delayed beat g_j to the interpolator no earlier than the phase
entry of burst beat B + j. TR_LATENCY = TR_DL_CYCLES + TR_INTERP_PIPE +
TR_EGRESS_PIPE = 56, within TR_LATENCY_MAX = 62, so that every symbol leaves
at most 64 cycles after its input beat. bcr_tr_top checks both at
elaboration.

Because the engine runs a fixed TR_ENGINE_LAG behind the input and spans are
at least TR_SPAN_GAP beats apart, two bursts never need the engine in one
cycle. A descriptor lives from its burst's first engine cycle to its last
output beat, at most ``J + 2`` cycles, so TR_DESC_DEPTH = 4 holds every
descriptor at the closest grant spacing. A phase entry waits at most
``TR_DL_CYCLES + 3 - TR_ENGINE_LAG`` cycles, which sets TR_PHASE_DEPTH (32).
Both queues carry overflow and underflow assertions, and each gives its
head entry from a register.

Unit ports
----------

The ports of every unit are fixed below. Types are those of ``bcr_tr_pkg``.

.. code-block:: systemverilog

   module bcr_tr_ingress (
       input  logic                     i_clk,
       input  logic                     i_rst_n,
       input  logic                     i_s_tvalid,
       input  tr_beat_t                 i_s_tdata,
       input  logic                     i_g_tvalid,
       input  tr_grant_t                i_g_tdata,
       output logic                     o_g_tready,
       output logic [TR_TS_W-1:0]       o_now,         // timestamp at the port
       output logic                     o_beat_valid,  // low only after reset
       output tr_beat_t                 o_beat,        // beat b in cyc(b) + 1
       output logic [TR_BEAT_IDX_W-1:0] o_beat_idx,
       output logic                     o_win_start,   // with beat FB on o_beat
       output tr_win_t                  o_win,
       output logic                     o_dl_valid,
       output tr_beat_t                 o_dl_beat,     // beat b in cyc(b) + TR_DL_CYCLES
       output logic [TR_BEAT_IDX_W-1:0] o_dl_idx,
       output tr_events_t               o_events       // grant, refusals, gap
   );

   module bcr_tr_detect (
       input  logic                     i_clk,
       input  logic                     i_rst_n,
       input  logic                     i_beat_valid,
       input  tr_beat_t                 i_beat,
       input  logic [TR_BEAT_IDX_W-1:0] i_beat_idx,
       input  logic                     i_win_start,
       input  tr_win_t                  i_win,
       input  logic [TR_PAT_W-1:0]      i_pattern,     // active pattern
       input  logic [TR_THR_W-1:0]      i_thr,
       input  logic [TR_H_W-1:0]        i_half,
       input  logic [TR_LEVEL_W-1:0]    i_level,
       output logic                     o_dec_valid,
       output tr_dec_t                  o_dec,
       output tr_events_t               o_events       // found, not_found
   );

   module bcr_tr_timing (
       input  logic                     i_clk,
       input  logic                     i_rst_n,
       input  logic                     i_beat_valid,
       input  tr_beat_t                 i_beat,
       input  logic [TR_BEAT_IDX_W-1:0] i_beat_idx,
       input  logic                     i_dec_valid,
       input  tr_dec_t                  i_dec,
       output logic                     o_desc_valid,
       output tr_desc_t                 o_desc,
       input  logic                     i_desc_pop,
       output logic                     o_phase_valid,
       output tr_phase_t                o_phase,
       input  logic                     i_phase_pop
   );

   module bcr_tr_interp (
       input  logic                     i_clk,
       input  logic                     i_rst_n,
       input  logic                     i_dl_valid,
       input  tr_beat_t                 i_dl_beat,
       input  logic [TR_BEAT_IDX_W-1:0] i_dl_idx,
       input  logic                     i_desc_valid,
       input  tr_desc_t                 i_desc,
       output logic                     o_desc_pop,
       input  logic                     i_phase_valid,
       input  tr_phase_t                i_phase,
       output logic                     o_phase_pop,
       output logic                     o_valid,       // TR_INTERP_PIPE after g_j
       output beat_t                    o_beat,
       output tr_side_t                 o_side
   );

   module bcr_tr_egress (
       input  logic                     i_clk,
       input  logic                     i_rst_n,
       input  logic                     i_valid,
       input  beat_t                    i_beat,
       input  tr_side_t                 i_side,
       output logic                     o_m_tvalid,
       output logic [BEAT_W-1:0]        o_m_tdata,
       output logic [TUSER_IN_W-1:0]    o_m_tuser,
       output logic                     o_m_tlast,
       output logic                     o_srec_valid,
       output logic [TR_SREC_W-1:0]     o_srec,
       output logic                     o_erec_valid,
       output logic [TR_EREC_W-1:0]     o_erec,
       output tr_events_t               o_events       // limit
   );

   module bcr_tr_regs (
       input  logic                     i_clk,
       input  logic                     i_rst_n,
       // APB4 as at the top, through bcr_apb_front
       input  logic [TR_TS_W-1:0]       i_now,
       input  tr_events_t               i_events,      // OR of the units' events
       output logic [TR_THR_W-1:0]      o_thr,
       output logic [TR_LEVEL_W-1:0]    o_level,
       output logic [TR_H_W-1:0]        o_half,
       output logic [TR_PAT_W-1:0]      o_pattern,     // active pattern
       output logic                     o_irq
   );

The descriptor carries the burst's start record, its first output beat g_0
(``first_out``) and L. The phase entry of each output beat carries its shift,
its coefficient phase, the drift and the drift-limit flag so far, and
``last`` on the burst's last beat. The interpolator starts a burst when the
delayed beat's index equals ``first_out`` of the head descriptor, pops one
phase entry with every output beat and the descriptor with the last. It
keeps the two delayed beats before the current one, so its three-beat window
is ``g_j - 2`` to ``g_j``. The side information travels with each beat to
the egress, which sends the start record with the first beat and the end
record, taken from the last phase entry, with the last.

bcr_tr_ingress
--------------

The grant queue holds TR_GRANTS accepted grants in flops with their sequence
numbers and span beats. The checks of a taken grant run in its cycle against
the last accepted grant's T0 and LB, which are held apart from the queue, so
a refusal never waits. Every taken grant is written into the free slot at
the write pointer, and only an accepted one moves the pointer, so the checks
do not drive the write enables. The head entry is registered for the
hand-over and is valid on ``o_win`` in the cycle of ``o_win_start``. The
delay line is ``bcr_delay_line`` with TR_DL_CYCLES - 1 words of TR_BEAT_W
bits plus the beat index, written every cycle from the registered input
beat.

bcr_tr_detect
-------------

The detector keeps Z and e of the samples of the last TR_LOOKAHEAD + 1
beats. Each cycle it registers the input beat, forms the products of the
beat registered in the cycle before and Z and e from the products of the
beat before that. The 2 LANES candidates of the beat TR_LOOKAHEAD beats back
are adder trees over the weights of the captured pattern: each term of C is a
sum or difference of Re Z and Im Z with factors 0, 1 or 2. The sum and the
difference of Re Z and Im Z are formed with Z and held with it, and each
candidate (bcr_tr_detect_cand) selects and negates the forms of its own
samples (2 Re Z, 2 Im Z, Re Z + Im Z or Re Z - Im Z) by the weights, sums them
in its two trees and squares the sums into its metric. The metrics P of
a beat's candidates, with the last of the previous beat and the first of the
next, feed a running peak that is reset at the window's first candidate. The
threshold product and the fine position's division run once, after the
window's last candidate. The quotient has five bits, so the division
compares 32 ``|num|`` with all sixteen multiples of ``den`` in one cycle. The
settings of a window are captured with ``i_win_start`` and held with the
window until its decision leaves.

The stages are counted from the cycle in which a beat is on ``i_beat``
(stage 0). The decision of a window whose last candidate lies in beat c is
on ``o_dec`` in stage 13 of beat c + TR_LOOKAHEAD, which is within
TR_DET_PIPE = 14 cycles of ``cyc(c + TR_LOOKAHEAD)``.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - the input beat registered in five copies, one for each operand of
       the two products of a sample and one for its power
   * - 1
     - the products of every new sample with itself and with the sample one
       symbol earlier, summed over I and Q within each polarization
   * - 2
     - Z and e of every new sample: the sum over both polarizations, the
       rounding and the saturation, and Re Z + Im Z and Re Z - Im Z
   * - 3
     - Z, its sum and difference, and e of the last TR_LOOKAHEAD + 1 beats
       held in ``z_r``, ``zs_r``, ``zd_r`` and ``e_r``
   * - 4 and 5
     - correlation trees C of the candidates
   * - 4 to 7
     - energy E of the candidates
   * - 5
     - the next beat placed against every queued window: inside it or not,
       and the mask of its candidates in the window
   * - 6
     - the oldest open window selected, its mask taken, the window retired
       at its last beat
   * - 6 and 7
     - metric P of the candidates
   * - 8
     - best candidate of each group of eight
   * - 9
     - best candidate of the beat, in at most two parts
   * - 10
     - running peak merged with the beat's best
   * - 11
     - E squared, ``|num|`` and ``den`` of the window's peak
   * - 12
     - the threshold product in eight parts of E squared, the sign of
       ``den`` and its odd multiples
   * - 13
     - threshold test, and 32 ``|num|`` compared with the sixteen multiples
       of ``den`` and the quotient counted, with the decision registered on
       ``o_dec``

The beat is registered inside the detector and the products take a stage of
their own because the products, their sum, the rounding and the saturation
in one stage, driven from the register of bcr_tr_ingress, missed the clock
(``make synth-tr``). The products in a stage of their own, driven from the
unit's input port, missed it as well in a synthesis of the detector alone,
and so did they from a single copy of the beat register, by the fan-out of
each bit into six products.

Stage 5 places the beat against each of the four queue entries, and the
selection in stage 6 is then a multiplexer. A window written in stage 5 is
marked outside without reading the ports. Its first candidate lies in or
after its span's first beat FB, which is on the input in that cycle, and the
beat placed in stage 5 lies at least TR_LOOKAHEAD beats before FB, so the
window cannot hold it. An assertion checks this at every window start. The
weights of the next window reach the trees only after the last candidate c
of the previous grant has left them, because FB - c is at least
TR_LOOKAHEAD + 3. This bound is met with no cycle to spare, so a further
stage ahead of the trees needs the weights held back by as many cycles.

bcr_tr_timing
-------------

The tone unit forms the ten sums of every input beat and writes them into a
history of TR_HIST_BEATS beats (32). The history holds running sums of the
fields in TR_TSUM_W bits, modulo 2^TR_TSUM_W, so the sum over a window is the
difference of two entries. The engine works on one burst beat a
cycle: it reads the history over the beat's clipped smoothing window, sums,
normalizes, forms the trace and the determinant, runs two CORDICs, applies
the phase rule, unwraps, limits the drift and forms the shift and the
coefficient phase of the output beat. The unwrap is a one-cycle recurrence
on the previous beat's phase. With the burst's first beat the engine also
forms m0, g_0, the offset and the gain (reciprocal square root by table and
one Newton step), and pushes the descriptor.

bcr_tr_interp
-------------

Per output beat the gain scales the eight coefficients of the beat's phase,
the shifter picks 2 LANES + 6 samples of each polarization from the three
beats by the entry's shift, and every lane forms its 8-tap sums for I and Q
of X and Y in two cycles, before rounding and saturation. The first cycle
forms the products of each pair of taps as one sum, and the second adds the
four pair sums and the rounding half as one sum, each with a single
carry-propagate add. Registering pair sums instead of the eight products
halves the lane registers. The start record in ``o_side`` is zero on every
beat but the first, and the end record on every beat but the last. A cycle
outside a burst leaves with ``o_valid`` low and ``o_beat`` and ``o_side``
zero.

bcr_tr_egress
-------------

The egress registers the beat, zeroes the lanes past ``lanes`` in the last
beat, forms ``tuser`` and ``tlast``, and drives both records and their valids
from the side information.

bcr_tr_regs
-----------

The register unit decodes APB accesses through ``bcr_apb_front`` without wait
states. A write to THR, LEVEL, SMOOTH, a PATTERN word or PAT_COMMIT is held for a
cycle and then applied, so the outputs show it from the second cycle after its
access phase. The detector captures the settings with ``i_win_start`` in
``cyc(FB) + 1``, so a write that completes before ``cyc(FB)`` reaches the
window and one that completes in ``cyc(FB)`` or later does not. Counters and
STATUS take ``i_events`` in the cycle it is high, and STATUS and IRQ_EN
writes act at the end of the access phase.

Unit boundary timing
--------------------

Every unit is laid out on its own, and so are the sub-modules named below,
so each of their ports has a timing budget. Times are measured from the clock
edge at the registers, because all units hang on one balanced clock tree. The
figures are those of Bursa-CR and Bursa-EQ.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum (ps)
     - minimum (ps)
   * - unit output, valid after the edge
     - 417
     - 30
   * - unit input, arrival after the edge
     - 417
     - 30
   * - output on a path through the unit, valid after the edge
     - 834
     - 30
   * - input on a path through the unit, arrival after the edge
     - 834
     - 30

The interpolator and the detector are split along their sub-modules. A
sub-module that is laid out apart is left out of the unit that holds it, and
every net between the two becomes a port of each. These ports take the
budgets above like any unit port. Every instance of such a sub-module takes
the same parameters, so it is laid out once.

.. list-table::
   :header-rows: 1

   * - sub-module
     - held in
     - instances
   * - bcr_tr_interp_lane
     - bcr_tr_interp
     - 64, one for each lane
   * - bcr_tr_detect_cand
     - bcr_tr_detect, inside bcr_tr_detect_corr
     - 128, one for each candidate of a beat, with its two trees and its
       squarer

Two groups of paths cross a unit without a register, and their ports get the
figures of a path through a unit. The interpolator pops both queues of
bcr_tr_timing in the cycle in which the delayed beat's index meets
``first_out`` of the head descriptor, and its valid, beat and side outputs
are forced to zero by ``i_rst_n`` in the same cycle, on their way into the
output registers of bcr_tr_egress.

.. list-table::
   :header-rows: 1

   * - unit
     - outputs
     - from inputs
     - receiving unit
   * - bcr_tr_interp
     - ``o_desc_pop``, ``o_phase_pop``
     - ``i_dl_valid``, ``i_dl_idx``, ``i_desc_valid`` and ``i_desc``
     - bcr_tr_timing (``i_desc_pop``, ``i_phase_pop``)
   * - bcr_tr_interp
     - ``o_valid``, ``o_beat``, ``o_side``
     - ``i_rst_n``
     - bcr_tr_egress (``i_valid``, ``i_beat``, ``i_side``)

The time read through APB (``i_now`` to ``o_prdata`` in bcr_tr_regs) also
crosses a unit, but it ends at a port of the block, which keeps its own
figures.

Ports that are also ports of the block (the input stream and the grants in
bcr_tr_ingress, the output stream and the records in bcr_tr_egress, the APB
port and ``o_irq`` in bcr_tr_regs, and ``i_rst_n`` everywhere) keep the port
timing of the interface specification and are timed from the clock edge at
``i_clk``.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - unit
     - words x bits (production)
     - kind
   * - delay line
     - bcr_tr_ingress
     - 46 x (5,120 + 26)
     - RAM macros behind ``bcr_delay_line``
   * - tone history
     - bcr_tr_timing
     - 32 x 340
     - flops
   * - descriptor and phase queues
     - bcr_tr_timing
     - 4 descriptors, 32 phase entries
     - flops
   * - coefficient table
     - bcr_tr_interp
     - 64 x 8 x 12
     - constant
   * - grant queue
     - bcr_tr_ingress
     - 16 x (64 + 8 + 2 x 26)
     - flops

Builds
------

.. list-table::
   :header-rows: 1

   * - build
     - file list
     - LANES, TR_W_MAX, TR_D
   * - production
     - ``rtl/bcr_tr.f``
     - 64, 128, 128
   * - tr_l16
     - ``rtl/bcr_tr_l16.f``
     - 16, 32, 32
   * - tr_w32
     - ``rtl/bcr_tr_w32.f``
     - 64, 32, 128
   * - tr_d32
     - ``rtl/bcr_tr_d32.f``
     - 64, 128, 32
