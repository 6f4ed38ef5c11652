Bursa-CR microarchitecture
==========================

The block runs on one clock with one synchronous active-low reset, and it
takes one beat in every cycle. The input has no backpressure, so every unit
between the input port and the output buffer runs without stalls and carries
a valid bit with each beat. The only point that waits is the read side of the
output buffer.

The input stream is split in two. The delay line holds every beat for
DELAY_BEATS cycles. Meanwhile the estimator takes the burst's window, forms
the least-squares estimate of the frequency offset and places the result in
the NCO's queue before the burst's first beat leaves the delay line. The NCO
removes the offset, the CPE removes the carrier phase of each polarization,
the sync unit finds each polarization's quadrant, and the egress unit applies
the rotation and sends the burst out with its record.

::

                +-> bcr_pow4 -> bcr_xcorr -> bcr_solve --+ results
                |   (r^4,       (MACs,       (CORDIC,     |
   stream in ---+    window      lag sums)    unwrap, LS, |
   bcr_ingress  |    store)                   table)      v
                +-> delay line ----------------------> bcr_nco -> bcr_cpe -> bcr_sync -> bcr_egress -> stream out
                                                                                         (buffer, rotation,
   APB <-> bcr_regs (configuration, counters, interrupt)                                  record)

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - function
   * - bcr_ingress
     - Framing, look-ahead for the last beat, framing errors and start
       spacing, sequence numbers, per-burst capture of N, M and the threshold,
       admission to a window slot, window tap, descriptors, delay line
   * - bcr_pow4
     - Fourth power of every symbol, window energy C(0), two-slot window
       store
   * - bcr_xcorr
     - Slot state, job scheduler with deadline check, 4 x LANES complex MACs
       over lag pairs, carry-save reduction, lag-sum accumulators
   * - bcr_solve
     - Normalization and CORDIC of every lag sum, predicted-slope unwrap, least
       squares, quality, reliability, source table, two contexts, result
       queue
   * - bcr_nco
     - Result pop and sequence check, 32-bit phase per burst, lane offsets,
       sine and cosine lookup, derotation
   * - bcr_cpe
     - Fourth-power phase per group of eight symbols and polarization, track
       modulo one carrier turn, slip count, derotation
   * - bcr_sync
     - Correlation with the sync word at the programmed offset, rotation
       decision per polarization
   * - bcr_egress
     - Output buffer, record slots, head-of-burst hold, rotation, overrun,
       AXI4-Stream output
   * - bcr_regs
     - APB4 slave, configuration, staged sync word, source table access,
       counters, status and interrupt

Three modules serve Bursa-CR and Bursa-EQ alike, so that the two blocks keep
one copy of the logic they have in common.

.. list-table::
   :header-rows: 1

   * - module
     - function
     - used by
   * - bcr_framer
     - Input register, framing, framing errors and start spacing
     - bcr_burst_front
   * - bcr_burst_front
     - Time base, burst fields, admission slot, position in the burst's head
       (the estimator window here, the training in Bursa-EQ), look-ahead
       stage, delay line and ingress events
     - bcr_ingress, bcr_eq_ingress
   * - bcr_build_checks
     - Elaboration checks of the lane count, the delay line, the queue depth
       and the sequence number width
     - bcr_top, bcr_eq_top

Per-burst information moves in order. Descriptors go from bcr_ingress to
bcr_solve, results from bcr_solve to bcr_nco, and sync decisions from
bcr_sync into the record slots of bcr_egress. Every entry carries the burst
sequence number, and every queue has assertions against overflow and
sequence mismatch. The record fields of the result ride with the burst's last
beat from bcr_nco onwards, and bcr_cpe adds the slip count.

Estimator timing
----------------

A job is the correlation and solve of one window. The correlator computes two
lags over the whole window in one pass, so a job takes ``ceil(M/2)`` passes
of ``max(N/LANES, 6)`` cycles. The first pass runs on the arriving fourth
powers when the job can start at the burst's first beat. Later passes read
the window store back to back. The six-cycle floor is the time the solver
needs per pass to update its slope.

A beat read from the window store reaches the MACs two cycles after the read,
through the RAM's read register and the read-data register at the output of
bcr_pow4, so bcr_xcorr reads two cycles ahead of the MACs. The end of a pass
on the arriving fourth powers is known only in its last cycle, so a job that
starts on arrival and has more passes reads its window's first beat in the
cycle after its start. No other read follows before the pass ends, the read
data holds that beat, and the second pass takes it in the cycle after the
first pass ends while its second beat is read. That read, in the last cycle of
the pass, is the only one that an input decides (the window's last beat at
``i_z_side``), and it goes out even when the window turns out short. Every
other read and every read address come from registers.

A waiting job is never ready while a pass on the arriving fourth powers runs,
because its window follows that window and is at least four beats long. It
starts once the running job has no read left, so its first operand follows
the job before it without a gap.

.. list-table::
   :header-rows: 1

   * - step
     - cycles at N = 512, M = 16
     - cycles at N = 1024, M = 16
   * - input port to the first fourth power at the MACs (bcr_ingress 2,
       bcr_pow4 2)
     - 4
     - 4
   * - window's last beat at the port to the last MAC operand
     - 60
     - 116
   * - MAC, carry-save reduction, accumulate and the two lag-pair registers
     - 5
     - 5
   * - normalize and CORDIC of the last lag pair
     - 9
     - 9
   * - unwrap, least-squares sum and scale
     - 3
     - 3
   * - reliability, table access and push
     - 2
     - 2
   * - window's last beat to the result in the queue
     - 79
     - 135
   * - burst's first beat to the result in the queue
     - 86
     - 150

The production delay line is 160 beats, which leaves 10 cycles of margin at
N = 1024 and M = 16. bcr_pkg derives it as
``ceil(M_MAX/2) * max(N_MAX/LANES, 6) + 32`` and bcr_top checks it at
elaboration.

The deadline check in bcr_xcorr compares the time base of bcr_ingress with a
limit derived from the burst's first-beat time at the input port (t_first).
The limit is the last cycle in which the job's first operand may reach the
MACs, ``t_first + DELAY_BEATS - 19 - ceil(M/2) * max(N/LANES, 6)``. The
result is in the queue 19 cycles after the last operand, so a job at its limit
has its result there one cycle before the first beat reaches bcr_nco. A job
that starts on arrival takes its first operand in its start cycle, four cycles
after the first beat. A stored job starts two cycles ahead of its first
operand, which is read from the window store, and its slot therefore keeps a
limit two cycles earlier. A job that starts on arrival is at least 9 cycles
inside its limit in every build, because the delay line's 32 cycles of margin
exceed the 23 of the front and back ends.

Pipelines
---------

.. list-table::
   :header-rows: 1

   * - unit
     - latency in cycles
     - structure
   * - bcr_ingress
     - 2 to the tap, DELAY_BEATS to the delay-line output
     - input register with the framing decision, look-ahead register that
       decides the last beat, RAM of DELAY_BEATS - 2 words
   * - bcr_pow4
     - 2 to the fourth powers, 3 more for C(0), 2 from a window-store read
       to its data
     - first squaring, second squaring with the window-store write, two
       reduction stages and the C(0) accumulator; the RAM's read register
       and a read-data register at the unit output
   * - bcr_xcorr
     - 5 from a pass's last operand to its lag pair
     - lag selection and partial products with seven compressor levels,
       eight levels, three levels, the accumulator's compressor level and
       carry-propagate add, two lag-pair registers
   * - bcr_solve
     - 14 from the last lag pair to the push
     - normalization, eight CORDIC stages of two iterations, unwrap,
       least-squares sum and scale, a radix-16 quotient for the quality
       ratio, reliability and table access
   * - bcr_nco
     - 5
     - step and base accumulator, lane phases, lookup, derotation products,
       their sum with rounding and saturation
   * - bcr_cpe
     - 18
     - fourth power, wait for the next beat while the take mask of the
       window is decoded and registered, window sum, seven CORDIC stages,
       three track stages, lookup, derotation products, their sum with
       rounding and saturation, while the beats wait in a 32-word RAM
   * - bcr_sync
     - 1 for the beats, 4 more for the decision
     - per-lane correlation terms, two reduction stages, decision
   * - bcr_egress
     - 3 with no hold
     - buffer write, read, rotation and output register, with a burst's head
       held until its decision

bcr_ingress keeps two register stages of the full beat, and its RAM does the
rest of the delay. The input register is kept for the port timing. An input
can arrive late in the cycle (see Port timing in the Bursa-CR interface
specification), and the framing decision it feeds enables every bit of the
look-ahead register, so the decision starts from registers. The look-ahead
register is needed by the function, because a beat must wait one cycle to
learn whether it ends its burst. It drives the window tap and the RAM's write
port. The RAM is read straight into bcr_nco, which registers the beat in its
first stage, so the delay line has no register of its own on either side of
the RAM. The RAM holds DELAY_BEATS - 2 words, and the latency from the input
port stays at DELAY_BEATS.

Each lag component in bcr_xcorr is reduced from seven booth rows for each of
its 4 x LANES products plus a constant row (1,793 rows at production) by L
levels of 3:2 compressors (18 at production). The first stage also selects the
lag operands and forms the booth rows, so it takes only ``(L + 1) * 2 / 5``
levels. The second takes three quarters of the rest and the third the
remainder, all in integer arithmetic. That gives 7, 8 and 3 levels at
production and 6, 6 and 2 at 16 lanes, followed by the accumulator's own
compressor level and its carry-propagate add. The operand selects (the lag
pair of the pass, and the choice between the arriving beat and the store's
read data) reach every operand bit of the first stage. Each has a register
copy for each polarization and group of four lanes (32 at production), kept
apart in synthesis, so that every copy can be placed among its own loads. The
lag pair is registered twice.
The first register sits at the MAC trees, and the second drives the unit
outputs and can be placed near the ports. A job's end is marked in the end
queue as its last pair leaves the first register, so the job end reaches
bcr_solve one cycle after the last lag pair.

With ``tready`` high, a burst's first output beat leaves
``DELAY_BEATS + (S + 1) * 64/LANES + 30`` cycles after its first input beat
(191 at production with S = 0). This figure is added up from the unit
latencies above. The top-level tests check the looser bound of the
specification on every burst.

The estimator's context in bcr_solve is released with a job's last lag pair,
because the pass pipeline carries everything the job still needs. A waiting
job in bcr_xcorr is dropped as soon as starting it would miss its deadline,
so its slot frees early.

bcr_solve tells bcr_xcorr whether a job may start (``o_ctx_free``, a free
context and room in the done queue) from a register. A job that bcr_xcorr
starts reaches bcr_solve in the next cycle, and bcr_xcorr never starts in two
cycles in a row, so the flag is formed from the state that bcr_solve will
have in the next cycle, which already holds the job of this cycle. It is the
same flag that the state of each cycle gives, a cycle early, so no start is
held back. In bcr_xcorr the flag decides only registers: a stored job's first
read goes out whether a context is free or not, and its data is not used when
the job does not start.

bcr_regs loads each APB request into registers in its setup phase (``PSEL``
high, ``PENABLE`` low): the direction, word address, write data and strobe
check, and with them the table request (``o_tbl_req``) and the table clear
(``o_tbl_clear``) of the access phase that follows. The access phase decodes,
answers and writes from those registers. Its read data is selected from the
registers and inputs of that cycle, so the counters, STATUS and the table
valid bits read as they stand in the cycle in which the access completes, and
``o_pready`` of a table access follows the acknowledge of bcr_solve in the
same cycle. The only block input that reaches an output in the same cycle is
``i_rst_n``, because ``o_pready`` must be low while ``i_rst_n`` is low. The
request registers follow the bus and are not reset, so that an access held
across a reset completes in the first cycle after it. A table request held
across a reset reaches bcr_solve during the reset as well, where a write can
land only in an entry whose valid bit the same reset clears. The registers
rely on the setup phase that APB puts ahead of every access phase, and
assertions in bcr_regs check that it is there and that the registers hold the
request of each access phase. The shared bcr_apb_front of Bursa-EQ answers
from the bus in the access phase and is not used here.

Unit boundary timing
--------------------

Every unit is laid out on its own, so each unit port has a timing budget.
Times are measured from the clock edge at the registers, because all units
hang on one balanced clock tree. Nearly every unit output comes from a
register, at most through a few gates, so the receiving unit gets most of the
period.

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

A path through a unit has no register between its input and output port,
which leaves no time inside the unit under the plain budget. These ports get
the later figure, which gives the crossing unit 417 ps and the receiving unit
what is left of the period. The receiving units end these paths in
registers, so no path crosses two units.

.. list-table::
   :header-rows: 1

   * - unit
     - output
     - from inputs
     - receiving unit
   * - bcr_nco
     - ``o_res_pop``
     - ``i_valid``, ``i_res_valid``
     - bcr_solve (``i_res_pop``)
   * - bcr_xcorr
     - ``o_rd_en``
     - ``i_z_side``
     - bcr_pow4 (``i_rd_en``)

bcr_regs drives its table requests (``o_tbl_req``, ``o_tbl``,
``o_tbl_clear``) from registers and meets the plain output budget. The table
inputs of bcr_solve (``i_tbl_req``, ``i_tbl``, ``i_tbl_clear``) keep the later
arrival of a path through a unit.

Ports that are also ports of the block (the AXI4-Stream ports in bcr_ingress
and bcr_egress, the APB port and ``o_irq`` in bcr_regs, and ``i_rst_n``
everywhere) take the port timing of the interface specification, which is
given at the block's ``i_clk``. In the assembled block the balanced tree
clocks every register one block clock latency (L_BLOCK) after ``i_clk``. That
is the deepest unit tree plus the top-level distribution to the unit clock
pins, and the pin of a unit with a shorter tree is padded to match. A unit is
laid out with nothing ahead of its clock pin, so these ports are also timed
from the edge at the unit's registers, with the interface figures moved by
L_BLOCK.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum (ps)
     - minimum (ps)
   * - block input, arrival after the edge
     - 417 - L_BLOCK = -383
     - 30 - L_BLOCK = -770
   * - block output, valid after the edge
     - 2083 - 417 - L_BLOCK = 866
     - 30 - L_BLOCK = -770

L_BLOCK is a budget of 800 ps, about 650 ps for the deepest unit tree at WC
and 150 ps for the top-level distribution, and the layout constraints hold it
as ``block_clock_latency``. The unit trees were measured in the layouts of
``make pnr UNIT=...`` as the earliest and latest clock arrival at the unit's
registers after the edge at the unit's ``i_clk`` (table below), in all nine
units. The deepest tree, that of bcr_cpe, reaches 573.9 ps at WC, which with
the 150 ps allowance gives 723.9 ps, inside the budget. The same figure is
used at BC, where the trees are about 40% shorter, so the hold checks at the
block inputs ask for more delay at BC than the assembled block needs.

.. list-table::
   :header-rows: 1

   * - unit
     - WC earliest (ps)
     - WC latest (ps)
     - BC earliest (ps)
     - BC latest (ps)
   * - bcr_ingress
     - 252.9
     - 410.3
     - 151.7
     - 238.9
   * - bcr_pow4
     - 374.6
     - 443.1
     - 227.5
     - 269.7
   * - bcr_cpe
     - 248.9
     - 573.9
     - 152.3
     - 337.7
   * - bcr_solve
     - 87.3
     - 269.8
     - 56.1
     - 151.1
   * - bcr_regs
     - 71.6
     - 94.5
     - 42.5
     - 55.8
   * - bcr_egress
     - 217.1
     - 526.9
     - 127.3
     - 293.5
   * - bcr_sync
     - 164.5
     - 190.3
     - 95.2
     - 111.6
   * - bcr_nco
     - 311.1
     - 354.4
     - 183.4
     - 211.0
   * - bcr_xcorr
     - 339.4
     - 396.0
     - 196.7
     - 233.3

A block input may change 30 ps after ``i_clk``, so every path from one must
take about 770 ps at each corner before it reaches a register. A path from a
block input through a unit to a register of another unit in the same cycle
must take as long. On a unit output that path would have to take at least
800 ps at BC and at most 1,217 ps at WC, and the buffers of the layout are
about 2.3 times slower at WC than at BC, so no unit output follows a block
input in the same cycle. A block output may change from 770 ps before the
edge, so a path from a block input to a block output needs no hold delay.
``i_rst_n`` reaches ``o_pready`` in bcr_regs and ``o_m_tvalid`` in bcr_egress
in this way, and the registers behind it in those two units are padded by
hold repair rather than by a chain at the pin.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - unit
     - words x bits (production)
     - implementation
   * - delay line
     - bcr_ingress
     - 2 x 79 x 2,587 (valid, sideband, data)
     - bcr_ram_1r1w, register-file tiles
   * - window store
     - bcr_pow4
     - 2 x 16 x 3,072
     - bcr_ram_1r1w, register-file tiles
   * - CPE delay
     - bcr_cpe
     - 32 x 2,678
     - bcr_ram_1r1w, register-file tiles
   * - output buffer
     - bcr_egress
     - 64 x 2,677 (data, sideband, record)
     - bcr_ram_1r1w, register-file tiles
   * - descriptor and result queues
     - bcr_solve
     - 64 x 92 and smaller
     - bcr_ram_1r1w, flops where the queue is small
   * - source table
     - bcr_solve
     - 256 x 32
     - bcr_ram_1p, one fakeram7_256x32

The wrappers use a flop array up to 4,096 bits. Above that, bcr_ram_1r1w tiles
ASAP7 fakeregfile macros (32x46 up to 32 words, 64x64 up to 64 words, 128x64
above) and bcr_ram_1p tiles fakeram7_256x32. Both have a registered read with
one cycle of latency, and the read data holds until the next read. bcr_ram_1r1w
forwards the write data when the address being written is read in the same
cycle, so the macro's own behavior in that case never shows. The delay line and
the CPE delay never read the word being written, so they leave the forwarding
register out, and an assertion in the wrapper checks that the two addresses
differ. Where the tiles form more than one row, bcr_ram_1r1w registers the
row of each read and selects that row for every bit of the read data. The
parameter ROW_COPIES (1 by default, as in every unit of Bursa-CR) splits the
read data into that many groups of bits, each selected by its own copy of the
register, loaded with the same value and kept apart in synthesis. The output
of bcr_ram_1p is undefined in the cycle after a write. The
simulation models of the macros are in ``dv/models``. The record slots, the
job-end queue and the other small tables use flops.

The delay line is split into banks of at most 128 words, placed in series,
whose depths differ by one word at most. Each bank is a ring with its own
pointers, and the read data of one bank is the write data of the next, so
every bit runs from one column of tiles to the next with no read multiplexer.
A word that a bank reads before it has filled after reset is passed on as not
valid. ``ROW_COPY_W`` gives the ram of each bank a copy of its read-row
register for every group of that many bits of the word. Bursa-CR leaves it
at 0, which keeps a single register.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - production
     - rule
   * - LANES
     - 64
     - symbols per polarization per beat, divides 64, multiple of 8
   * - N_MAX
     - 1,024
     - multiple of 64, at least 256
   * - M_MAX
     - 16
     - at least 1, with 2 M_MAX below N_MIN (256)
   * - MACS
     - 256
     - 4 x LANES
   * - DELAY_BEATS
     - 160
     - ``ceil(M_MAX/2) * max(N_MAX/LANES, 6) + 32``
   * - QUEUE_DEPTH
     - 64
     - smallest power of two of at least ``ceil(DELAY_BEATS/3) + 8``
   * - BUF_DEPTH
     - 64
     - smallest power of two of at least ``16 * 64/LANES + 6 + 32 + 2 + 1``
   * - SEQ_W
     - 8
     - ``max(8, clog2(QUEUE_DEPTH + BUF_DEPTH) + 1)``, so that no sequence
       number repeats inside the block

The builds tested are the production build and four others: 16 lanes,
N_MAX = 256, M_MAX = 4 and M_MAX = 64. The file lists in ``rtl`` name them.
