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
wrappers, the delay line, the CORDIC and the NCO phase and sine table.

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
       in cycle L + 3 with ``short_train`` set when the burst's last beat at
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
