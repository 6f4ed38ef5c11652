Bursa-CR interface specification
================================

Bursa-CR recovers the carrier of each upstream burst of a dual-polarization
QPSK receiver. It takes one beat of X and Y symbols in every cycle, estimates
the frequency offset of each burst from its first N symbols, derotates the
whole burst, removes the carrier phase of each polarization, resolves the
quadrant from a sync word and sends the burst out with a per-burst record.
The block has one clock and one synchronous active-low reset.

Figures below are given for the production build (LANES = 64, N_MAX = 1024,
M_MAX = 16). Widths that depend on the build parameters are named after the
``bcr_pkg`` parameter that sets them.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``i_clk``
     - in
     - 1
     - clock, 480 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_s_tvalid``
     - in
     - 1
     - input beat valid (there is no ``tready``)
   * - ``i_s_tdata``
     - in
     - BEAT_W (2,560)
     - X and Y symbols
   * - ``i_s_tuser``
     - in
     - TUSER_IN_W (16)
     - burst start, source ID, valid-lane count
   * - ``i_s_tlast``
     - in
     - 1
     - last beat of the burst
   * - ``o_m_tvalid``
     - out
     - 1
     - output beat valid
   * - ``i_m_tready``
     - in
     - 1
     - output beat accepted
   * - ``o_m_tdata``
     - out
     - BEAT_W (2,560)
     - corrected X and Y symbols
   * - ``o_m_tuser``
     - out
     - TUSER_OUT_W (128)
     - per-beat tag and, on ``tlast``, the burst record
   * - ``o_m_tlast``
     - out
     - 1
     - last beat of the burst
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1 each
     - APB4 response
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_irq``
     - out
     - 1
     - level interrupt

Port timing
-----------

Every port is timed against the rising edge of ``i_clk`` (2,083 ps). The
figures assume a neighbour that launches from and captures into registers
with a short wire between.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum delay (ps)
     - minimum delay (ps)
   * - every input other than ``i_clk``, ``i_rst_n`` included
     - 417
     - 30
   * - every output
     - 417
     - -30

An input changes between 30 ps and 417 ps after the edge. An output must be
valid 417 ps before the edge and must hold until 30 ps after it.

Symbols and beats
-----------------

A symbol is a complex number with 10-bit two's complement I and Q. Lane 0 of a
beat is first in time. Lane ``l`` of X occupies ``tdata[20l+19:20l]`` and lane
``l`` of Y occupies ``tdata[20*LANES+20l+19:20*LANES+20l]``. Within a symbol, I
is in the lower 10 bits and Q in the upper 10 bits. The output uses the same
layout.

The constellation is (+-1 +-j)/sqrt(2). Every noiseless fourth power is a
negative real number. The estimator is scaled for a signal whose noiseless
symbol components are about +-128 (an RMS symbol magnitude of about 181).

Input sideband
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``start``
     - first beat of a burst
   * - 8:1
     - ``src``
     - source ID, taken from the first beat
   * - 8+LANE_CNT_W:9 (15:9)
     - ``lanes``
     - on the ``tlast`` beat, the number of valid lanes, 1 to LANES (0 or a
       value over LANES means LANES)

On every beat other than the last, all lanes are valid and ``lanes`` is
ignored. ``src`` is ignored except on the first beat.

Output sideband
^^^^^^^^^^^^^^^

Every output beat carries the tag of its burst. The record fields are valid on
the ``tlast`` beat and are zero on every other beat.

.. list-table::
   :header-rows: 1

   * - bits (production)
     - field
     - meaning
   * - 7:0
     - ``src``
     - source ID of the burst
   * - 15:8
     - ``seq``
     - burst sequence number (SEQ_W bits)
   * - 16
     - ``first``
     - first output beat of the burst
   * - 23:17
     - ``lanes``
     - valid lanes in this beat (LANES except on a partial last beat)
   * - 55:24
     - ``est``
     - computed estimate, signed, in 2^-32 turn per symbol, or zero when
       the burst was not estimated (short or busy)
   * - 87:56
     - ``step``
     - applied NCO step, same format
   * - 103:88
     - ``quality``
     - quality ratio, unsigned, 16 fraction bits, or zero when not
       estimated
   * - 104
     - ``fallback``
     - the stored estimate (or zero) was applied instead of ``est``
   * - 106:105
     - ``reason``
     - 0 none, 1 quality, 2 short, 3 busy
   * - 107
     - ``no_stored``
     - fallback found no valid table entry and applied zero
   * - 108
     - ``found_x``
     - sync word found on X
   * - 110:109
     - ``rot_x``
     - quarter turns applied to X (0 when not found)
   * - 111
     - ``found_y``
     - sync word found on Y
   * - 113:112
     - ``rot_y``
     - quarter turns applied to Y (0 when not found)
   * - 121:114
     - ``slips``
     - suspected cycle slips of both polarizations, saturating at 255
   * - 122
     - ``bad``
     - the burst was truncated or lost beats
   * - 123
     - ``bad_trunc``
     - the burst was truncated at the input
   * - 124
     - ``bad_overrun``
     - beats of the burst were dropped at the output buffer
   * - 127:125
     - reserved
     - zero

Lanes past ``lanes`` on a partial last beat carry zero. The order of the fields
is the order of ``tuser_out_raw_t`` in ``bcr_pkg``, ``src`` lowest. Builds with
another SEQ_W or LANE_CNT_W move the later fields accordingly.

Bursts
------

A burst opens on a beat with ``start`` set and ends on its ``tlast`` beat. Its
first N symbols form the estimation window, or the whole burst when it is
shorter. Each accepted burst gets a sequence number, zero for the first burst
after reset and one more, modulo 2^SEQ_W, for each later accepted burst.
Discarded bursts get none.

The settings N, M and the quality threshold are taken from the registers at
the burst's first beat at the input port. A register write that completes
before that cycle is seen by the burst, and one that completes in that cycle or
later is not.

Framing errors
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - case
     - behavior
   * - ``start`` while a burst is open
     - the open burst ends at its previous beat and is marked bad
       (``bad_trunc``), and the new burst opens
   * - ``start`` fewer than 3 cycles after the previous accepted start
     - the new burst is discarded up to its ``tlast`` or the next accepted
       start (an idle cycle does not end the discard), and one framing error
       is counted. A burst still open ends at its previous beat and is
       marked bad (``bad_trunc``).
   * - a beat with no open burst
     - discarded, one framing error counted for each such beat
   * - an idle cycle inside a burst
     - the burst ends at its previous beat and is marked bad (``bad_trunc``).
       Later beats without ``start`` are beats with no open burst.

A truncated burst keeps its window, shortened to the symbols received.

Estimation
----------

Fourth power
^^^^^^^^^^^^

The fourth power P4(r) of a symbol r = a + jb is formed in two squarings. The
first gives u = (a^2 - b^2) + j 2ab, and each component is rounded and
saturated as ``sat(SQ_W, (v + 2^(SQ_SHIFT-1)) >>> SQ_SHIFT)``. The second
squares u the same way, rounding with Z_SHIFT and saturating to Z_W bits.
Here ``>>>`` is an arithmetic shift, ``sat(W, v)`` clamps v to the W-bit two's
complement range, SQ_SHIFT = 8, SQ_W = 12, Z_SHIFT = 7 and Z_W = 12. Full-scale
input saturates and never wraps.

For 10-bit symbols the real part of u lies between -1024 and 1024 and its
imaginary part between -2044 and 2048, so the first squaring saturates only for
a = b = -512, whose imaginary part 2048 becomes 2047. Both components of the
second squaring saturate in both directions.

Lag sums
^^^^^^^^

For a window of W symbols per polarization with fourth powers z_k (k = 0 to
W-1), the lag sums are

``C(m) = sum over k = m..W-1 of z_k conj(z_(k-m))``, for X plus for Y,

for m = 1 to M, and ``C(0) = sum over k of |z_k|^2`` for X plus for Y. The sums
are exact (no rounding), and no accumulator wraps at N_MAX with every z at full
scale.

Angles
^^^^^^

The angle and magnitude of each lag sum come from one vectoring CORDIC,
defined here bit for bit because the record carries its results. Let
``s = max(0, bitlen(C(0)) - (CORDIC_W - 2))`` with CORDIC_W = 20, where bitlen
is the position of the highest set bit plus one. Then ``C0n = C(0) >> s``, and
the CORDIC input of lag m is ``x = Re C(m) >>> s`` and ``y = Im C(m) >>> s``,
held in CORDIC_X_W = 22 bits.

1. If ``x < 0``, set ``x = -x``, ``y = -y`` and ``a = 2^(ANG_W-1)``, else
   ``a = 0``.
2. For i = 0 to CORDIC_ITERS - 1 (16): if ``y < 0`` then
   ``x, y, a = x - (y >>> i), y + (x >>> i), a - T[i]``, else
   ``x, y, a = x + (y >>> i), y - (x >>> i), a + T[i]``, with all three
   updates taken from the old x and y.
3. The angle phi(m) is ``a`` modulo 2^ANG_W as a signed ANG_W-bit number (one
   turn is 2^24), and the magnitude mag(m) is the final ``x``.

T[i] = round(atan(2^-i) / 2pi * 2^24), the table ``ATAN_TABLE`` in bcr_pkg.

Unwrap and least squares
^^^^^^^^^^^^^^^^^^^^^^^^

Lags are solved in pairs, lags 2p-1 and 2p in pass p. Let
``S(k) = sum over j = 1..k of j Phi(j)`` and
``c(k) = round(2^32 / sum over j = 1..k of j^2)``, the function ``ls_coef``.

* ``Phi(1) = phi(1)``, the principal value.
* For lag 2 the prediction is ``pred = 2 Phi(1)``.
* For lag m in pass p >= 2 the prediction is ``pred = m * slope``, with
  ``slope = (S(2p-2) c(2p-2) + 2^31) >>> 32``.
* ``Phi(m) = pred + wrap(phi(m) - pred)``, where wrap takes the low ANG_W bits
  as a signed number.

The estimate is ``est = sat(32, (S(M) c(M) + 2^25) >>> 26)``, a signed phase
increment per symbol in units of 2^-32 turn. The fourth power scales the
frequency by four, so the capture range is ``|f| < baud/8`` (3.84 GHz at
30.72 GBaud), where lag 1 wraps.

The estimate grows with every wrapped difference ``wrap(phi(m) - pred)``, so it
is largest when each of them is at the end of its range. Even then ``|est|``
is at most 1,052,159,488 for M = 16 and 1,117,107,068 for M = 64, about half
of 2^31, and the saturation is never reached.

Quality and reliability
^^^^^^^^^^^^^^^^^^^^^^^

``Q = sum over m = 1..M of mag(m)`` and ``D = (M * C0n * 26981) >> 14``, where
26981 is the CORDIC gain times 2^14. The quality passes when ``D > 0`` and
``Q * 2^16 > THR * D``, with THR the 16-bit threshold register. The record's
quality is ``min(65535, floor(Q * 2^16 / D))``, or zero when D is zero.

A burst is estimated when it was admitted, its job was not dropped and its
window is not short. A window is short when it holds fewer than 256 symbols
(N_MIN, the shortest window the configuration allows) or 2M symbols or fewer.
An estimated burst is reliable when its quality passes. An all-zero window has
C(0) = 0, so it can never be reliable.

Fallback
^^^^^^^^

A reliable estimate is applied and written to entry ``src`` of the source
table, which marks the entry valid. Otherwise the valid entry of ``src`` is
applied, or zero with ``no_stored`` set. The reason is short when the window is
short, else busy when the burst was not estimated for lack of resources, else
quality. The table is read and written in burst order, so a fallback sees the
write of every earlier burst.

Admission and busy
^^^^^^^^^^^^^^^^^^

The estimator has two window slots and works on one job at a time. A burst is
admitted when a slot is free at its first beat. Jobs start in burst order, each
when the correlator is idle and the solver has one of its two contexts free. A
job that can start at the burst's first beat runs its first pass on the
arriving symbols. Otherwise it waits until its window is complete and reads
every pass from the window store. A waiting job starts 3 cycles after its
window's last beat at the earliest. A pass lasts ``max(N/LANES, 6)`` cycles,
and a job takes ``ceil(M/2)`` passes.

A short window is not estimated. A job that started at its first beat stops at
the window's last beat, and a window of one beat, which is short at its first
beat, starts no job. The slot of a short window is free for a burst whose first
beat comes 4 or more cycles after the window's last beat.

A pass over a window shorter than N lasts ``max(ceil(W/LANES), 6)`` cycles for
a window of W symbols. Job times are counted in cycles at the input port. A
job that starts on arrival starts in the cycle of its burst's first beat. The
passes of a job follow one another without a gap. The correlator is idle from
the cycle after a job's last pass, or after the window's last beat for a job
that stops, and the next job can start in that cycle. Cycle k of a pass (k = 0
for its first cycle) takes beat k of the window.

A job that runs frees its slot once its last pass has taken the window's last
beat. The slot is free for a burst whose first beat comes 2 or more cycles
after the cycle in which the last pass takes that beat, which is the last cycle
of the pass unless the window has fewer than 6 beats. A job of one pass that
starts on arrival frees its slot later, for a burst whose first beat comes 4
or more cycles after the last cycle of its pass.

A job takes a solver context when it starts. A job that runs frees it 6 cycles
after the last cycle of its last pass, and a job that stops frees it 2 cycles
after its end is taken. Every admitted burst has an end, and the ends are
taken in burst order, one a cycle, each once it is ready. The end of a job that
runs is ready 5 cycles after the last cycle of its last pass, that of a short
window in the cycle after its last beat, and that of a dropped job in the cycle
after its drop. A context freed in cycle F can be taken by a job that starts on
arrival in cycle F or later, and by a waiting job from cycle F + 2 on.

Results leave the solver in burst order, at most one a cycle, and every burst
has one, refused and short bursts too. Let L(k) be the cycle of the last beat
of the window of burst k, counting every burst. Its result is pushed in cycle
R(k) and is in the NCO's queue from cycle R(k) + 1. The push needs the burst's
descriptor and source table entry, and for an admitted burst its end and the
estimate of a job that runs:

* The descriptor is written in cycle L(k) - 2 and can be read from cycle O(k).
  O(k) is L(k) - 1 when ``R(k-2) <= L(k) - 2`` and ``O(k-1) <= L(k) - 2``, and
  otherwise ``max(L(k) + 1, R(k-2) + 2, O(k-1) + 1)``.
* The table entry is read in cycle ``F(k) = max(O(k), F(k-1) + 1)``, or one
  cycle later when that is cycle R(k-1) and burst k-1 writes its estimate to
  the table.
* The end is held from 2 cycles after it is taken, and the estimate from 18
  cycles after the last cycle of the job's last pass.

R(k) is the first cycle after F(k) and R(k-1) in which the end and estimate
are held. Terms of bursts before the first one after reset are left out. With
a backlog, results are pushed at two in every three cycles, and reliable
estimates at one in every two.

The solver also keeps at most 8 jobs open and starts no job while 8 are open.
A job is open from its start. A job that runs stays open until its result is in
the NCO's queue, and a job that stops until it frees its context. A place freed
in cycle F can be taken by a job that starts on arrival in cycle F or later,
and by a waiting job from cycle F + 2 on. The limit can hold a job back only
when a result is pushed later than 18 cycles after the last cycle of its job's
last pass, which happens when results wait behind those of earlier bursts.

The deadline is always counted with the full N. A job that starts s cycles
after its burst's first beat is estimated only when
``s + ceil(M/2) * max(N/LANES, 6) + 23 <= DELAY_BEATS``, where the 23 cycles
are those of the estimator's front and back ends. A job that meets this rule
has its result in the NCO's queue at most DELAY_BEATS - 1 cycles after the
burst's first beat, one cycle before that beat leaves the delay line. A job
that can start at the burst's first beat is checked then. A waiting job is
checked in every cycle from the cycle after its window's last beat while it is
the oldest waiting job, whether the correlator is idle or not. A waiting job
leaves the queue at the check that starts it, so the job behind it is the
oldest waiting job from the next cycle. The check in cycle c counts its start
as cycle c + 2. It is dropped with reason busy in the first cycle in which
that start would miss the deadline. The next job can
start on arrival from the cycle after the drop, and a waiting job from 3 cycles
after the drop. The slot of a dropped job is free for a burst whose first beat
comes 4 or more cycles after the drop.

The sustained rate is one estimated burst per ``ceil(M/2) * max(N/LANES, 6)``
cycles. Bursts that start at least that far apart are all estimated. At
N = 512 and M = 16 (64 cycles), in a run of bursts that start 65 or more cycles
apart, one more burst whose window ends 3 or more cycles before the next burst
of the run costs none of them its estimate, because the second slot holds its
window.

Sequence of results
^^^^^^^^^^^^^^^^^^^

Every accepted burst gets exactly one result, in burst order. Each result
carries the burst's sequence number, which is checked against the burst's own
when its first beat is derotated. A mismatch sets the ``SEQ_ERR`` status bit.
It is an internal error and does not occur in a correct design.

Correction
----------

Derotation
^^^^^^^^^^

The NCO phase of the burst starts at zero on its first symbol. Lane i of beat
b (b = 0 for the first beat) gets ``theta = (b * LANES * step + i * step) mod
2^32``, shared by X and Y. The lookup index is ``k = ((theta + 2^21) >> 22)
mod 1024`` into the tables ``COS[k] = round(2047 cos(2 pi k / 1024))`` and
``SIN[k] = round(2047 sin(2 pi k / 1024))``. A symbol a + jb is derotated to
``sat(10, (a COS + b SIN + 2^10) >>> 11)`` and
``sat(10, (b COS - a SIN + 2^10) >>> 11)``.

Carrier phase
^^^^^^^^^^^^^

Each polarization has its own phase track. The symbols of a beat form
LANES/8 groups of eight. Group g of beat b starts at burst symbol
``k0 = b * LANES + 8g``. Its window holds the burst's valid symbols k with
``k0 + 3 - L <= k <= k0 + 3 + L``, so it never takes symbols of another burst
or masked lanes. ``S_g`` is the sum of P4(y) over the window, and the group's
fourth-power phase is ``theta4_g = angle(-S_g)``. The angle is the CORDIC of
the angles section, without normalization, with inputs ``-Re S_g`` and
``-Im S_g``, 12 iterations, one turn equal to 2^12 and the table
round(atan(2^-i) / 2pi * 2^12), which bcr_pkg rounds from ``ATAN_TABLE``.

The track T is a 14-bit number, modulo one carrier turn, in units of 2^-14
carrier turn. The burst's first group sets T to theta4 sign-extended to 14
bits. Each later group adds ``d = wrap12(theta4_g - theta4_(g-1))``, the
difference taken as a signed 12-bit number. A group with no valid symbol
(past the lane count of the last beat) leaves T unchanged. A slip is
suspected when ``|d| > 1536`` (3/8 turn of the fourth power). The record's
slip count is the number of suspected slips of both polarizations, saturating
at 255.

The symbols of group g are derotated by T with the lookup index
``k = ((T + 8) >> 4) mod 1024`` and the rounding of the NCO.

Sync word
^^^^^^^^^

The sync word is 64 symbols, held in SYNC_WORD0 to SYNC_WORD3 as 128 bits.
Symbol j uses bit ``2j`` for I and bit ``2j+1`` for Q, where 0 stands for +1
and 1 for -1. Bit 0 of the word is bit 0 of SYNC_WORD0. The word sits at burst
symbols ``64 S`` to ``64 S + 63``, where S is the sync offset (0 to 15).

For each polarization, with y_j the corrected symbols and w_j the word symbols
(unscaled, +-1 +-j), ``R = sum of y_j conj(w_j)`` and
``E = sum of |Re y_j| + |Im y_j|``. The four candidate values are Re R, -Im R,
-Re R and Im R for rotations 0 to 3. The rotation is the one with the largest
value, the lower rotation on a tie. The word is found when that value times
256 is greater than the sync threshold times E. Otherwise, and for a burst
that ends before symbol ``64 S + 63``, the word is absent and the rotation is
zero.

A rotation r multiplies every symbol of that polarization of the burst by j^r:
r = 1 maps a + jb to -b + ja, r = 2 to -a - jb, and r = 3 to b - ja. A negated
-512 saturates to 511.

Output
------

Each burst leaves in order, with its own tag on every beat and its record on
its last beat. The first beat of a burst is held until the burst's sync
decision is known. The output buffer holds BUF_DEPTH beats (64 in production,
128 with 16 lanes). With ``tready`` low for up to 32 cycles at a time, bursts
two idle cycles apart and any sync offset, no beat is lost.

A beat holds its buffer entry from its arrival until the cycle it is
accepted at the output, and the entry is free again in the next cycle. A
stall adds to the beats held, and the backlog drains only in cycles without
an arriving beat. A stall of 32 cycles loses nothing once the backlog of
earlier stalls has drained.

When the buffer is full, an arriving beat is dropped and its burst is marked
bad (``bad_overrun``). One entry is kept for last beats, so a non-last beat is
dropped when one entry or none is free. A burst that keeps any beat always
delivers its last beat with ``tlast`` and its record. A burst that keeps no
beat produces no output, its sequence number is skipped and it is counted as
lost.

Latency
-------

The result of a burst that finds the estimator idle is in the NCO's queue at
most 80 cycles after the window's last beat at the input port, at N = 512 and
M = 16. The testbench observes the queue at ``bcr_top`` signal
``res_push``. At N = N_MAX and M = M_MAX it is there before the burst's first
beat leaves the delay line of DELAY_BEATS (160) cycles.

With ``tready`` high, a burst's first output beat leaves at most
``DELAY_BEATS + (S + 1) * 64 / LANES + 48`` cycles after its first input beat.

Reset
-----

While ``i_rst_n`` is low, ``o_m_tvalid`` is low, ``o_pready`` is low and input
beats are ignored. Reset clears all control state, valid bits, queues,
counters, status, the interrupt enable and the source table valid bits, and
sets every configuration register to its reset value. Memory contents are not
cleared, and no memory word is read before it is written. A burst that began
before reset ended is not resumed, and its later beats are beats with no
open burst. The first cycle with ``i_rst_n`` high accepts an input beat and an APB
access.

Registers
---------

The APB4 port has 12 address bits and 32-bit registers. Bits 1:0 of the
address are ignored. Accesses complete with no wait state, except source table
accesses, which take one wait state (none for a write refused with
``o_pslverr``), and more while the table is in use by the hardware. A write
with ``i_pstrb`` other than ``4'hf``, to a read-only register, to an unmapped
address or of an illegal value returns ``o_pslverr`` and changes nothing. A read of an unmapped address returns zero with
``o_pslverr``.

.. list-table::
   :header-rows: 1
   :widths: 12 14 8 8 18 10 30

   * - offset
     - register
     - access
     - bits
     - field
     - reset
     - description
   * - 0x000
     - ID
     - RO
     - 31:8
     - BLOCK
     - 0x424352
     - block code, ``BCR`` in ASCII
   * -
     -
     -
     - 7:4
     - MAJOR
     - 1
     - major version
   * -
     -
     -
     - 3:0
     - MINOR
     - 0
     - minor version
   * - 0x004
     - CTRL
     - W1
     - 0
     - CLEAR_COUNTERS
     - 0
     - a one clears every counter
   * -
     -
     -
     - 1
     - CLEAR_TABLE
     - 0
     - a one clears the valid bits of the source table
   * - 0x008
     - EST_CFG
     - RW
     - 10:0
     - N
     - 512
     - window length, a multiple of 64 from 256 to N_MAX
   * -
     -
     -
     - 22:16
     - M
     - 16
     - lag count, 1 to M_MAX
   * - 0x00C
     - QUAL_THR
     - RW
     - 15:0
     - THRESHOLD
     - 0x0F5C
     - quality threshold, 16 fraction bits (about 0.06)
   * - 0x010
     - CPE_CFG
     - RW
     - 4:0
     - L
     - 8
     - CPE window half-width L, 4 to 16
   * - 0x014
     - SYNC_CFG
     - RW
     - 3:0
     - S
     - 0
     - sync offset S, 0 to 15
   * -
     -
     -
     - 15:8
     - THR
     - 0x80
     - sync threshold, 8 fraction bits
   * - 0x018
     - STATUS
     - RW1C
     - 0
     - FRAMING
     - 0
     - framing error
   * -
     -
     -
     - 1
     - TRUNCATED
     - 0
     - truncated burst
   * -
     -
     -
     - 2
     - OVERRUN
     - 0
     - beat dropped at the output buffer
   * -
     -
     -
     - 3
     - LOST
     - 0
     - burst that kept no beat
   * -
     -
     -
     - 4
     - FALLBACK
     - 0
     - fallback of any reason
   * -
     -
     -
     - 5
     - SYNC_ABSENT
     - 0
     - sync word absent on a polarization
   * -
     -
     -
     - 6
     - SLIP
     - 0
     - suspected cycle slip
   * -
     -
     -
     - 7
     - SEQ_ERR
     - 0
     - sequence number mismatch at the NCO
   * - 0x01C
     - IRQ_EN
     - RW
     - 7:0
     - ENABLE
     - 0
     - interrupt enable of each STATUS bit
   * - 0x020 + 4i
     - SYNC_WORDi
     - RW
     - 31:0
     - WORD
     - 0
     - staged sync word bits 32i+31:32i (i = 0 to 3)
   * - 0x080 + 4i
     - TBL_VALIDi
     - RO
     - 31:0
     - VALID
     - 0
     - valid bits of source table entries 32i to 32i+31 (i = 0 to 7)
   * - 0x400 + 4i
     - SRC_TABLEi
     - RW
     - 31:0
     - STEP
     - 0
     - stored step of source i (i = 0 to 255)

The counters occupy 0x040 to 0x070 and are listed below. The ID register
reads 0x4243_5210, which is release 1.0. The reset column gives the value
that a read returns after reset. CTRL always reads zero, and a one written
to one of its bits acts once. A STATUS bit is sticky and is cleared by
writing a one to it.

Bits not named are reserved. They read zero and must be written with zero,
and a write that sets a reserved bit is illegal. The interrupt ``o_irq`` is
high while ``STATUS & IRQ_EN`` is non-zero.

The sync word registers are staged. A write to SYNC_WORD0, 1 or 2 changes
only the staged copy. A write to SYNC_WORD3 copies all four staged words to
the active word in one cycle. Reads return the staged copy.

A write to SRC_TABLE stores the value and marks the entry valid. A read of an
entry that is not valid returns zero. The hardware reads and writes the table
in burst order. An APB access waits while the hardware holds the table, so an
APB write that meets a hardware write to the same entry lands second. Clearing
the valid bits through CTRL takes effect in one cycle and does not wait.

Counters are 32 bits, saturate at 0xFFFF_FFFF and clear through CTRL. A clear
and an event in the same cycle leave the counter at zero. A STATUS bit that is
set by an event in the same cycle as a write of one to clear it stays set.

.. list-table::
   :header-rows: 1

   * - offset
     - counter
     - counts
   * - 0x040
     - BURSTS_IN
     - accepted bursts
   * - 0x044
     - ESTIMATED
     - bursts estimated (quality computed)
   * - 0x048
     - FB_QUALITY
     - fallbacks with reason quality
   * - 0x04C
     - FB_SHORT
     - fallbacks with reason short
   * - 0x050
     - FB_BUSY
     - fallbacks with reason busy
   * - 0x054
     - NO_STORED
     - fallbacks that applied zero
   * - 0x058
     - SYNC_ABSENT
     - polarizations without the sync word (up to two per burst)
   * - 0x05C
     - SLIPS
     - the records' slip counts, summed (at most 255 a burst)
   * - 0x060
     - OVERRUN
     - bursts that lost beats at the output buffer, lost bursts included
   * - 0x064
     - DROPPED
     - beats dropped at the output buffer
   * - 0x068
     - LOST
     - bursts that kept no beat
   * - 0x06C
     - FRAMING
     - framing errors
   * - 0x070
     - TRUNCATED
     - truncated bursts

Configuration during traffic
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

N, M and the quality threshold take effect at the next burst start at the
input port. L, the sync word, S and the sync threshold are taken by the CPE
and sync units at each burst's first beat as it reaches them. A burst whose
first beat enters the input port after the write completes uses the new
value. A burst that entered more than DELAY_BEATS + 32 cycles before the
write completed uses the old value. For a burst that entered in between, the
order is free and either value may be used. No setting changes inside a
burst.

Limitations
-----------

* The sustained estimation rate is one burst per
  ``ceil(M/2) * max(N/LANES, 6)`` cycles. Bursts that come faster fall back
  with reason busy.
* Gaussian noise at full scale, clipped to 10 bits, puts every sample on a
  corner of the input range. Its fourth power is coherent, so the quality
  metric passes it. The robustness figure holds for noise with a standard
  deviation of 128 per component, which does not clip.
* A burst shorter than 256 symbols always falls back with reason short.
