Bursa-EQ microarchitecture
==========================

Bursa-EQ is built from six units under ``bcr_eq_top``. bcr_eq_ingress frames
the input, keeps the two training slots and the delay line. bcr_eq_foe and
bcr_eq_cov share one read stream from the training store and find the coarse
offset and the correlations R and P. bcr_eq_solve schedules the jobs, inverts
R + lambda I, forms the taps and their quality, and chooses each burst's set in
burst order through the tap table. bcr_eq_fir filters the delayed stream with
two tap banks. bcr_eq_regs holds the registers, the training memory and the
counters. Modules that do the same job as in Bursa-CR are shared: the RAM
wrappers, the delay line, the ingress front end, the APB front end, the
elaboration checks of the top, the CORDIC and the NCO phase and sine table.

::

                 +--> bcr_eq_foe ------------------+ w
                 |   (lag sums, CORDIC, slope)     |
   AXI4-S in     |                                 v
   bcr_eq_ingress+--> bcr_eq_cov (R, then P) ---> bcr_eq_solve -----+ set
   (framing,     |      store reads              (schedule, inverse,|
    slots, store)|                                 taps, table)      v
                 +--> delay line ---------------------------> bcr_eq_fir --> AXI4-S out
   APB4 <-> bcr_eq_regs (configuration, training memory, table window, counters)

Unit boundaries
---------------

Every cycle below is counted at the unit boundary. c is the cycle in which a
burst's first beat is at the input port, and its timestamp is the value of
``o_now`` in that cycle. TB is T/LANES of the burst.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - timing
   * - ``now``
     - ingress, solve
     - free-running count of cycles since reset, EQ_TS_W bits
   * - ``slot_free``
     - solve, ingress
     - sampled in cycle c + 1 for the burst whose first beat is at the port
       in cycle c
   * - ``desc``
     - ingress, solve
     - one per accepted burst in cycle c + 2, with the settings captured in
       cycle c + 1 and the admission
   * - ``train``
     - ingress, solve
     - one per accepted burst, admitted or not: in cycle c + TB + 2 when the burst holds T
       symbols (with ``short_len`` set when it holds fewer than T + H), or
       in cycle L + 3 with ``short_train`` and ``short_len`` set when the burst's last beat at
       the port, in cycle L, left it with fewer than T symbols
   * - ``job``
     - solve, foe and cov
     - one-cycle pulse in the job's start cycle x
   * - store reads
     - cov, ingress; data to cov and foe
     - a read issued in cycle y returns data, reference and tag in cycle
       y + RD_LAT
   * - ``w``
     - foe, cov and solve
     - one-cycle pulse by cycle x + TB + max(TB, 6) (PA - 1) + FOE_LAT, since
       the shared lag solver takes a pass at most every 6 cycles
   * - ``r``
     - cov, solve
     - one-cycle pulse by cycle x + TB R_SWEEPS + R_LAT
   * - ``p``, ``et``
     - cov, solve
     - one-cycle pulse by x + max(TB R_SWEEPS, the time of w) + TB K + P_LAT
   * - ``set``
     - solve, fir
     - one-cycle pulse in cycle c + EQ_DELAY_BEATS - SET_LEAD, with the set and
       the record of the burst
   * - delay line
     - ingress, fir
     - a beat at the port in cycle y leaves the delay line in cycle
       y + EQ_DELAY_BEATS
   * - output
     - fir, ports
     - a beat leaves the delay line in cycle y and the output port in cycle
       y + FIR_PIPE
   * - ``tbl_req``, ``tbl_ack``
     - regs, solve
     - the request is held until the one-cycle acknowledge, which carries
       the read response
   * - events
     - ingress and solve, regs
     - one-cycle pulses

Read stream
^^^^^^^^^^^

bcr_eq_cov issues every store read of a job. From the start cycle x it reads
``max(R_SWEEPS, PA)`` sweeps of beats 0 to TB-1 back to back with tag kind
RF. bcr_eq_foe takes lags 2p+1 and 2p+2 from sweep p, and C(0) from sweep 0.
bcr_eq_cov takes R correlations 16g to 16g+15, in the order of ``r_index``,
from sweep g. Once the RF sweeps are done and w is known, bcr_eq_cov reads K
sweeps with tag kind P and takes P correlations 16g to 16g+15, in the order
of ``p_index``, from sweep g, together with the target of each beat from its
own NCO.

Units
-----

bcr_eq_ingress
^^^^^^^^^^^^^^

The time base, the input register and framing (``bcr_framer``), the burst
fields, the training position, the look-ahead stage, the delay line and the
ingress events are the shared ``bcr_burst_front``, which Bursa-CR's
bcr_ingress uses with its estimator window in place of the training. The
first beat of an accepted burst takes the
lower free slot in the cycle after it reaches the port, and in the same cycle
the burst's settings and its training bank are copied into the slot
(``bcr_eq_ingress_store``: two snapshots of T_MAX reference symbols in flops
and a training store of 2 TB_MAX beats in ``bcr_ram_1r1w``). The store has no
write-to-read bypass, so a beat is read only after it has been written, which
the earliest job start of c + TB + 3 leaves room for. The beat after the
training is in the input register while the training's last beat is held, so
the training report knows whether the burst reaches T + H symbols. The delay
line is the shared ``bcr_delay_line`` with a bank depth of 256, one macro
depth at production, and the sideband waits one cycle so that a truncation,
known one cycle late, lands on the burst's last kept beat.
At production the bank is two rows of tiles deep, and each tile column of 64
bits has its own copy of the bank's read-row register (``ROW_COPY_W`` of 64),
because a single register selected the row for every bit of the line's
output through a deep buffer tree.

``o_dl_data`` and ``o_rd_data`` leave registers, because the macros take
218 ps from the clock to their read data, about half of the 417 ps of a unit
output. The line's output register follows a bank one word shorter
(``OUTPUT_REG`` of ``bcr_delay_line``). The training store is read in the
cycle in which the request arrives at the unit's inputs, and its data is
registered beside the request register, so a read still returns in
RD_LAT cycles. A store word is therefore neither written in the cycle of its
read nor in the cycle after it.

bcr_eq_foe
^^^^^^^^^^

The lag sums take five stages: the input register with the current and the
previous beat, the lag select with conj(delta) r formed by adds and shifts
(lanes with k - m < 0 masked), the per-lane products summed over both
polarizations, the shared carry-save tree over the lanes (``bcr_xcorr_csa``)
and the accumulator with one carry-propagate add (``bcr_xcorr_acc``). Each
finished lag pair waits in a small flop RAM for the shared lag solver of
Bursa-CR (``bcr_solve_pass``, with the step shift of 24 as a parameter), which
takes a pass at most every 6 cycles. That pace sets the step's time at short
trainings, as the job length states.

bcr_eq_cov
^^^^^^^^^^

The engine has 16 correlation slots of LANES radix-4 Booth products each,
reduced in three stages with the shared tree and accumulator of Bursa-CR's
correlator, and a separate tree of 2 LANES squares for E_t. Each slot selects
its operands from the current beat and the beats before and after it. The
select of a slot is registered once for every group of eight lanes, with the
same value in the same cycle, and the copies are kept apart in synthesis so
that each is placed among its loads. A slot uses only the select bits that
some sweep can set for it, and the others have no loads. The
target of each beat comes from ``bcr_nco_phase`` and one ``bcr_nco_lut`` per
lane, four cycles after its read, in time for the multiply stage. The reads of
a job start in its start cycle, and the P sweeps start in the cycle in which
both the RF sweeps have ended and w has arrived, so R and P come out at the
last cycle their bounds allow. They need no slack, because no stage of the
read stream or the engine ever waits. A read returns RD_LAT cycles after its
issue, the sweeps follow back to back, and the P sweeps wait only for w,
whose own bound is part of the P bound, so each output cycle is a fixed count
from the job start. A stage added for slack would add a cycle to R_LAT or
P_LAT, and so to the job length of the interface specification, which decides
the busy fallbacks and slot releases at the ports. The assertions
``a_r_in_time`` and ``a_p_in_time`` of bcr_eq_cov fail in the first cycle
past each bound, the bound of P taken with w at the bound of bcr_eq_foe.

bcr_eq_gj
^^^^^^^^^

The correlations are registered, the diagonal load is added and the global
shift sh0 is found, and the pivot loop starts in the third cycle. The matrix
is kept in place, DIM x DIM plus one diagonal entry per row, and turned by one
row and one column at each pivot so that the pivot always sits at (0, 0) and
no wide multiplexer is needed. A pivot takes three cycles: the two products of
every entry, taken in halves of the shared factor, then the subtract with the
row's magnitude OR, then the leading-sign shift and the write back. The pivot
and each row's pivot-column entry have eight copies to cut the multiplier
fan-out. The reciprocals of the final pivots come from a 256-entry seed
table, one Newton step and a remainder check that makes the result the exact
floor, nine stages per row after the loop. At K = 7 the result is ready 97
cycles after the correlations, against GJ_LAT = 98.

bcr_eq_taps
^^^^^^^^^^^

S is formed four output columns a cycle (eight above K = 8), with P taken in
halves and every product at most 18 x 18 bits. S q_i is taken from three
18-bit chunks of S, then shifted, rounded and saturated. F is summed by a
four-input tree over the halves of P, the fit is decided by one product
compare, and the quality by a radix-4 restoring divider. The result is ready
33 cycles after the start at K = 7, within W_LAT.

bcr_eq_solve
^^^^^^^^^^^^

bcr_eq_sched keeps the two slots and the engine. The job length ACQ(T, M) is
read from a table of every legal T and M that ``acq_cycles`` fills at
elaboration, so no arithmetic is done on it in hardware, and the deadline rule
compares the age ``now - t_first`` with the limit. bcr_eq_table keeps the
descriptor queue in ``bcr_ram_1r1w``, with the short and ran flags of each
burst in flops indexed by its sequence number, the two-entry buffer of solved
sets, matched by sequence number, and the tap table in ``bcr_ram_1p`` with its
valid bits in flops. The set of a burst is chosen at c + EQ_DELAY_LIMIT, the
table is written or read in that cycle, and the set leaves two cycles later.
An APB table command takes the port in the first cycle the hardware leaves
free and is acknowledged in the next.

bcr_eq_fir
^^^^^^^^^^

The first stage registers the beat from the delay line. The second builds the
window of the beat with H symbols of the previous beat and H of the next, zero
outside the burst, and registers the taps of the beat's bank for each group
of 16 lanes. Each lane then forms its four sums of 4K products and the
rounding half as one sum of products, which synthesis builds as one
carry-save tree with a single carry-propagate add, and registers it. The last
stage shifts, saturates and masks the lanes past the count, with the mask of
each lane decoded from the lane count a stage ahead and registered. A set
arrives two cycles ahead of its burst, waits in the idle bank and takes over
at the burst's first beat, while the previous burst's last beat still reads
the old bank.

bcr_eq_regs
^^^^^^^^^^^

The access decode and the PREADY and PSLVERR logic are the shared
``bcr_apb_front``, which also holds the APB protocol assertions. Writes to the configuration and
the training memory pass through one pipeline register, so bcr_eq_ingress,
which samples them in the cycle after a first beat, sees exactly the writes
that completed before that beat. A TBL_CMD write holds ``o_pready`` low until
the table acknowledges it, and a read command loads the window from the
acknowledge.

Unit boundary timing
--------------------

Every unit is laid out on its own, and so are the sub-modules named below,
so each of their ports has a timing budget. Times are measured from the clock
edge at the registers, because all units hang on one balanced clock tree. The
figures are those of Bursa-CR.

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

The largest units are split along their sub-modules. A sub-module that is
laid out apart is left out of the unit that holds it, and every net between
the two becomes a port of each. These ports take the budgets above like any
unit port. Where a sub-module has several instances they are alike, so it is
laid out once.

.. list-table::
   :header-rows: 1

   * - sub-module
     - held in
     - instances
   * - bcr_eq_gj
     - bcr_eq_solve
     - 1
   * - bcr_eq_taps
     - bcr_eq_solve
     - 1
   * - bcr_eq_gj_row
     - bcr_eq_gj
     - 27, one for each row but the pivot row
   * - bcr_eq_fir_lane
     - bcr_eq_fir
     - 64, one for each lane

bcr_eq_gj_row does not fit these budgets. A row multiplies its operands in
the cycle in which they leave the kept copies and the store of bcr_eq_gj, and
its output is shifted in the cycle that writes it back into the store, so
both of its boundaries lie inside paths of nearly a full period.

Three paths cross a unit without a register, and their ports get the
figures of a path through a unit. The start of the taps crosses bcr_eq_solve,
because the taps start in the cycle in which the later of the elimination
result and P arrives. A TBL_CMD write crosses bcr_eq_regs, which passes the
command to the table in the cycle of the APB access. The read request of
bcr_eq_cov crosses it, because the first read of R leaves in the cycle of the
job start, and the first read of P in the cycle in which w arrives where w
comes after the reads of R.

.. list-table::
   :header-rows: 1

   * - unit
     - outputs
     - from inputs
     - receiving unit
   * - bcr_eq_solve
     - the start, P and E_t of bcr_eq_taps
     - ``i_p_valid``, ``i_p``, ``i_et`` and the valid of bcr_eq_gj
     - bcr_eq_taps (``i_valid``, ``i_p``, ``i_et``)
   * - bcr_eq_regs
     - ``o_tbl_req_valid``, ``o_tbl_req``
     - APB inputs
     - bcr_eq_solve (``i_tbl_req_valid``, ``i_tbl_req``)
   * - bcr_eq_cov
     - ``o_rd_en``, ``o_rd_slot``, ``o_rd_beat``, ``o_rd_tag``
     - ``i_job_valid``, ``i_job`` and ``i_w_valid``
     - bcr_eq_ingress (``i_rd_en``, ``i_rd_slot``, ``i_rd_beat``,
       ``i_rd_tag``)

Ports that are also ports of the block (the AXI4-Stream input in
bcr_eq_ingress, the output stream and the record in bcr_eq_fir, the APB port
and ``o_irq`` in bcr_eq_regs, and ``i_rst_n`` everywhere) keep the port timing
of the interface specification and are timed from the clock edge at
``i_clk``.
