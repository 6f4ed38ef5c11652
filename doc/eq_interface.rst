Bursa-EQ interface specification
================================

Bursa-EQ is the burst-mode 4x4 real MIMO equalizer ahead of Bursa-CR. It takes
one beat of X and Y symbols in every cycle, finds each burst's taps from the
burst's own training by least squares, filters the whole burst with them and
sends it on with exactly the input format of Bursa-CR, so the two blocks
connect port to port. The carrier offset stays in the output. The block has
one clock and one synchronous active-low reset, and neither stream has
backpressure.

Figures are given for the production build (LANES = 64, NTAPS = 7,
T_MAX = 512, M_MAX = 16). Widths and constants that depend on the build are
named after the ``bcr_eq_pkg`` or ``bcr_pkg`` parameter that sets them. K
stands for NTAPS and H for (K-1)/2.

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
   * - ``i_s_tvalid``, ``i_s_tdata``, ``i_s_tuser``, ``i_s_tlast``
     - in
     - 1, BEAT_W (2,560), TUSER_IN_W (16), 1
     - input stream, the format of Bursa-CR's input
   * - ``o_m_tvalid``, ``o_m_tdata``, ``o_m_tuser``, ``o_m_tlast``
     - out
     - 1, BEAT_W, TUSER_IN_W, 1
     - equalized stream, equal in width and meaning to Bursa-CR's input ports
   * - ``o_rec_valid``
     - out
     - 1
     - burst record valid, with the first output beat of each burst
   * - ``o_rec``
     - out
     - EQ_REC_W (72)
     - burst record
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr`` (12),
       ``i_pwdata`` (32), ``i_pstrb`` (4), ``i_pprot`` (3)
     - in
     -
     - APB4 requester side, ``i_pprot`` ignored
   * - ``o_pready``, ``o_prdata`` (32), ``o_pslverr``
     - out
     -
     - APB4 response
   * - ``o_irq``
     - out
     - 1
     - level interrupt

Port timing is that of Bursa-CR: every input changes between 30 ps and 417 ps
after the rising edge of ``i_clk`` (2,083 ps), and every output is valid
417 ps before the edge and holds until 30 ps after it.

Streams
-------

Beats, symbols and the input sideband (``start``, ``src``, ``lanes``) have the
layout given in the Bursa-CR interface specification (Symbols and beats, Input
sideband). The output uses the same layout. On the output:

* ``start`` is set on the first beat of each burst and ``tlast`` on its last
  beat. Every output burst is well formed: it opens with ``start``, has no
  idle cycle inside and ends with ``tlast``.
* ``src`` carries the burst's source ID on every beat.
* ``lanes`` is the count of valid lanes (1 to LANES) on the ``tlast`` beat and
  zero on every other beat. Lanes past the count carry zero.

Every beat of an accepted burst leaves exactly EQ_LATENCY cycles after it was
at the input port, where EQ_LATENCY = EQ_DELAY_BEATS + FIR_PIPE
(EQ_DELAY_BEATS = 228 and FIR_PIPE = 4 in production). A beat that is
discarded by the framing rules produces an idle output cycle. The output
carries no beat of a burst that began before the last reset.

Burst record
^^^^^^^^^^^^

``o_rec_valid`` is high in the cycle of each burst's first output beat, and
``o_rec`` holds the record then. ``o_rec`` is zero in every other cycle. The
fields are those of ``eq_record_t``, ``seq`` lowest, zero-padded to a whole
byte.

.. list-table::
   :header-rows: 1

   * - bits (production)
     - field
     - meaning
   * - 7:0
     - ``seq``
     - burst sequence number (EQ_SEQ_W bits)
   * - 15:8
     - ``src``
     - source ID
   * - 17:16
     - ``reason``
     - 0 none, 1 quality, 2 short, 3 busy
   * - 19:18
     - ``kind``
     - applied set: 0 new, 1 stored, 2 identity
   * - 35:20
     - ``quality``
     - residual ratio, unsigned with 16 fraction bits, zero when no job ran
       to its end
   * - 67:36
     - ``step``
     - coarse offset w, signed, in 2^-32 turn per symbol, zero when no job
       ran to its end
   * - 71:68
     - reserved
     - zero

Bursts and framing
------------------

A burst opens on a beat with ``start`` set and ends on its ``tlast`` beat. The
framing rules, their counting and the three-cycle spacing of accepted starts
are those of Bursa-CR (Bursa-CR interface specification, Framing errors),
with the output side adapted as follows. A truncated burst ends at its
previous beat, which leaves with ``tlast`` and the lane count of a full beat.
A discarded beat leaves as an idle cycle. Each accepted burst gets a sequence
number, zero for the first after reset and one more, modulo 2^EQ_SEQ_W, for
each later one.

The settings T, M, A, lambda, the threshold and the training bank are taken
from the registers at the burst's first beat at the input port. A register
write that completes before that cycle is seen by the burst. The burst trains
against the content of its bank in that same cycle: the bank is copied into
the burst's slot when it is admitted, so a later rewrite of the bank, or a
switch to the other bank, never changes a burst already admitted.

In what follows c is the cycle in which a burst's first beat is at the input
port, TB = T/LANES, and a burst's length is its number of valid symbols.

Training
--------

A burst begins with T known training symbols on each polarization. Training
symbol k is held in the training memory as 4 bits: bit 0 for I of X, bit 1
for Q of X, bit 2 for I of Y and bit 3 for Q of Y, where 0 stands for +1 and 1
for -1. Its value is the 2-vector d_k = (d_X,k, d_Y,k) of QPSK entries
(+-1 +-j). r_k is the received 2-vector at burst symbol k, and x_a,k the four
real tributaries (a = 0 to 3 for XI, XQ, YI, YQ). Sums below are exact
integers, over the training only (0 <= k < T, and every other index used
inside [0, T)), and none wraps at T_MAX with every input at full scale.

Coarse offset
^^^^^^^^^^^^^

For lag m the weight is ``delta_k(m) = (d_X,k conj(d_X,k-m) + d_Y,k
conj(d_Y,k-m)) / 2``, a complex integer with parts in -2 to 2, and

``C(m) = sum over k = m..T-1 of conj(delta_k(m)) * (r_X,k conj(r_X,k-m) + r_Y,k conj(r_Y,k-m))``

for m = 1 to M, and ``C(0) = 2 * sum over k of (|r_X,k|^2 + |r_Y,k|^2)``.
Angles, magnitudes, the unwrap and the least squares over the lags follow the
Bursa-CR interface specification (Angles, Unwrap and least squares) with C(0)
and C(m) of this section, and two changes: lag 1 keeps its principal value
over a full turn, and the step is
``w = sat(32, (S(M) c(M) + 2^23) >>> 24)``, signed, in 2^-32 turn per symbol.
The capture range is therefore ``|f| < baud/2`` (15.36 GHz at 30.72 GBaud).

Target
^^^^^^

The NCO phase of training symbol k is ``theta_k = k w mod 2^32``, and its
lookup index ``i_k = ((theta_k + 2^21) >> 22) mod 1024`` into the tables COS and
SIN of the Bursa-CR interface specification (Derotation). For each
polarization with training symbol dI + j dQ, the target is

``tI = (A (dI COS - dQ SIN) + 2^10) >>> 11`` and
``tQ = (A (dI SIN + dQ COS) + 2^10) >>> 11``,

with A the 8-bit amplitude register. t_c,k (c = 0 to 3) are the four real
target tributaries, and ``E_t = sum over k and c of t_c,k^2``.

Correlations
^^^^^^^^^^^^

The taps of output tributary c apply to input tributary a at offset n - H
(n = 0 to K-1). Row index i = a K + n numbers the DIM = 4K regressors.

* ``c_ab(l) = sum over k = 0..T-1-l of x_a,k x_b,k+l`` for l = 0 to K-1.
* R is DIM x DIM with ``R(aK+n, bK+n') = c_ab(n'-n)`` for n' >= n and
  ``c_ba(n-n')`` otherwise.
* ``P(aK+n, c) = sum over k of x_a,k+n-H t_c,k``, over the k with both
  indices in [0, T).

Elimination
^^^^^^^^^^^

Let ``nb(v)`` be the number of bits of v below its sign bit (the bit length of
v for v >= 0 and of -v-1 for v < 0), and GJ_W = 18.

1. ``A0 = R + lambda I``, with lambda the 20-bit register. ``sh0 = max(0, b -
   (GJ_W - 1))``, where b is the largest nb over all entries of A0. The
   working matrix is DIM x 2 DIM: ``m(i, j) = A0(i, j) >>> sh0`` on the left
   and 2^(GJ_W - 2) at ``m(i, DIM + i)``, zero elsewhere, on the right. The
   right half starts at the scale of the left, so the first renormalization
   does not leave it with a bit or two.
2. For pivot p = 0 to DIM-1 in turn, every row i other than p becomes
   ``v(j) = m(p, p) m(i, j) - m(i, p) m(p, j)`` for all j, computed exactly,
   and is then renormalized as ``m(i, j) = v(j) >>> s`` if
   ``s = max nb(v) - (GJ_W - 1)`` is positive, or ``v(j) << -s`` otherwise.
   Row p is unchanged. The scale of each row cancels in step 3, so it is
   not kept.
3. For each row i with ``d = m(i, i) > 0``: ``nb_i = nb(d)``,
   ``q_i = floor(2^(2 GJ_W - 3) / (d << (GJ_W - 1 - nb_i)))``. A row with
   ``m(i, i) <= 0`` has a failed pivot, and its q_i and nb_i are zero.

Taps
^^^^

For each row i and output tributary c:

``S(i, c) = sum over j of m(i, DIM + j) P(j, c)``,

``sw_i = 2 GJ_W - 4 + nb_i + sh0 - TAP_FRAC`` and the tap
``W(i, c) = sat(12, (S(i, c) q_i + 2^(sw_i - 1)) >>> sw_i)``, a signed 12-bit
value with TAP_FRAC = 9 fraction bits. A row with a failed pivot has zero
taps. W(aK+n, c) is the tap of output c on input a at offset n - H.

Quality and reliability
^^^^^^^^^^^^^^^^^^^^^^^

``F = sum over i and c of W(i, c) P(i, c)`` and
``E_r = E_t 2^TAP_FRAC - F``, the training residual in tap units. The fit
passes when no pivot failed, ``E_t > 0`` and
``E_r 2^16 < THR E_t 2^TAP_FRAC``, with THR the 16-bit threshold register. The
record's quality is ``min(65535, floor(E_r 2^16 / (E_t 2^TAP_FRAC)))`` for
E_r > 0, zero for E_r <= 0, and 65535 when E_t = 0.

A burst's set is reliable when the burst was admitted, its job ran to its end,
the burst holds at least T + H symbols and the fit passes.

Fallback
^^^^^^^^

A reliable set is applied (kind new) and written to entry ``src`` of the tap
table, which marks the entry valid. Otherwise the valid entry of ``src`` is
applied (kind stored), or the identity set (kind identity: tap 2^TAP_FRAC on
each tributary at n = H, zero elsewhere). The reason is short when the burst
holds fewer than T + H symbols, else busy when no job ran to its end, else
quality, and none for a reliable set. The table is read and written in burst
order, when each burst's set is chosen, so a fallback sees the write of every
earlier burst.

Filter
^^^^^^

Output tributary c of burst symbol k is

``y_c,k = sat(10, (sum over a, n of W(aK+n, c) x_a,k+n-H + 2^(TAP_FRAC-1)) >>> TAP_FRAC)``,

where x is zero outside the burst (index below zero or at or past the burst's
length). Every symbol of a burst, the training included, is filtered with the
burst's applied set. Output X is y_0 + j y_1 and Y is y_2 + j y_3.

Admission, jobs and busy
------------------------

The engine works on one job at a time and has two training slots. A burst is
admitted when a slot is free at its first beat, and then takes the lower free
slot and a copy of its training bank. A burst that is not admitted falls back
with reason busy.

A job's length is ``ACQ(T, M)`` cycles, the function ``acq_cycles`` of
``bcr_eq_pkg``. With R_SWEEPS = ceil((10 + 16 (K-1)) / 16), P_SWEEPS = K,
PA = ceil(M/2), the step's time ``FOE = TB + max(TB, 6) (PA - 1) + FOE_LAT``
and the constants of the package, R_LAT = 6, FOE_LAT = 20,
GJ_LAT = 14 + 12 K (98 at K = 7), P_LAT = 6 and W_LAT = 36,

``ACQ = max(TB R_SWEEPS + R_LAT + GJ_LAT, max(TB R_SWEEPS, FOE) + TB P_SWEEPS + P_LAT) + W_LAT``.

At T = 512 and M = 16 it is 196 cycles.

* The job of an admitted burst is eligible from cycle c + TB + 3 when the
  burst holds at least T symbols. A burst that ends with fewer than T symbols
  never gets a job, and its slot is free for a burst whose first beat comes 3
  or more cycles after its last beat.
* Jobs are taken in burst order (an older burst's job is always eligible
  before a younger one's). The oldest eligible job starts in the first
  cycle x in which the engine is idle and ``(x - c) + ACQ <= EQ_DELAY_LIMIT``
  (EQ_DELAY_LIMIT = EQ_DELAY_BEATS - DEC_LEAD, 224 in production). A waiting
  job is dropped with reason busy in the first cycle in which that rule
  fails, and its slot is free for a burst whose first beat comes 1 or more
  cycles after the drop. No job starts in the cycle of a drop.
* A job started in cycle x keeps the engine until cycle x + ACQ, when the
  next job can start, and its slot is free for a burst whose first beat
  comes in cycle x + ACQ or later. Its set is decided by cycle x + ACQ.

A burst that finds the engine idle has its set decided at the latest
ELIGIBLE_LAT + ACQ cycles after the training's last beat, 200 at T = 512 and
M = 16, when its job ends. The set itself can be complete a few cycles before
that. The highest sustained rate is one solved burst per ACQ(T, M) cycles,
reached with trained bursts that come ACQ cycles apart. Faster bursts fall
back with reason busy, except that a burst that arrives while a job runs can
wait in the second slot, so the rate of solved bursts depends on the arrival
pattern.

Registers
---------

The APB4 port has 12 address bits and 32-bit registers. Accesses complete with
no wait state, except tap table commands, which wait with ``o_pready`` low
until the command has been carried out. A write with ``i_pstrb`` other than
``4'hf``, to a read-only register, to an unmapped or unaligned address, of
an illegal value or with a reserved bit set returns ``o_pslverr`` and changes
nothing. A read of an unmapped or unaligned address returns zero with
``o_pslverr``. Reserved bits read as zero.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - bits
     - reset
     - description
   * - 0x000
     - ID
     - RO
     - 31:0
     - 0x4245_0100
     - block code ``BE``, major 1, minor 0
   * - 0x004
     - PARAMS
     - RO
     - 31:0
     -
     - LANES in 7:0, NTAPS in 15:8, T_MAX/64 in 23:16, M_MAX in 31:24
   * - 0x008
     - TRAIN
     - RW
     - 15:0 T, 20:16 M
     - T 512, M 16
     - training length, a multiple of 64 from 64 to T_MAX, and lag count,
       1 to M_MAX (reset values capped at T_MAX and M_MAX)
   * - 0x00C
     - AMP
     - RW
     - 7:0
     - 128
     - target amplitude A, 1 to 255
   * - 0x010
     - LAMBDA
     - RW
     - 19:0
     - 4096
     - diagonal load lambda
   * - 0x014
     - THR
     - RW
     - 15:0
     - 0x8000
     - residual threshold, 16 fraction bits
   * - 0x018
     - BANK
     - RW
     - 0
     - 0
     - training bank taken by the next bursts
   * - 0x020
     - STATUS
     - W1C
     - 6:0
     - 0
     - sticky events, bits as listed below
   * - 0x024
     - IRQ_EN
     - RW
     - 6:0
     - 0
     - interrupt enable per STATUS bit
   * - 0x080
     - TBL_CMD
     - RW
     - 9:8 op, 7:0 src
     - 0
     - tap table command: op 1 reads entry ``src`` into the window, 2 writes
       the window to the entry and marks it valid, 3 marks the entry invalid.
       Op 0 is illegal. A read returns the last command.
   * - 0x084
     - TBL_STATUS
     - RO
     - 0
     - 0
     - the entry of the last read command was valid
   * - 0x100 to 0x11C
     - counters
     - RO
     - 31:0
     - 0
     - BURSTS, SOLVED, FB_QUALITY, FB_SHORT, FB_BUSY, FB_IDENTITY,
       FRAMING_ERR, TRUNCATED, in that order, each counting modulo 2^32
   * - 0x400 + 4w
     - TAP_WIN
     - RW
     - 31:0
     - none
     - word w of the tap window, w = 0 to TAP_WORDS-1 (42)
   * - 0x800 + 0x200 b + 4w
     - TRAIN_MEM
     - RW
     - 31:0
     - none
     - word w of training bank b, w = 0 to T_MAX/8-1, symbol 8w+s in bits
       4s+3:4s

STATUS and IRQ_EN bits: 0 FRAMING (framing error), 1 TRUNC (truncated burst),
2 FB_QUALITY, 3 FB_SHORT, 4 FB_BUSY, 5 FB_IDENTITY, 6 SEQ_ERR. ``o_irq`` is
high while any STATUS bit is set whose enable is set. A STATUS bit set by an
event in the cycle of a W1C write that clears it stays set.

Counters and events
^^^^^^^^^^^^^^^^^^^

BURSTS counts accepted bursts at their first beat, FRAMING_ERR and TRUNCATED
count as in Bursa-CR. SOLVED and the fallback counters count each accepted
burst once, when its set is chosen: SOLVED for kind new, FB_QUALITY,
FB_SHORT and FB_BUSY by reason, and FB_IDENTITY for kind identity. A burst
counted in FB_IDENTITY is also counted under its reason. SEQ_ERR is an
internal error: a descriptor and a solved set that disagree on the sequence
number. It does not occur in a correct design.

Tap table
^^^^^^^^^

The table has 256 entries, one per source, each a tap set of
16 K W_TAP = 1,344 bits in one-port SRAM, and a valid bit per entry that
reset clears. Tap (c, a, n) is at flat index ``(c 4 + a) K + n`` and occupies
bits ``12 f + 11 : 12 f`` of the set, and window word w holds bits
``32 w + 31 : 32 w``. A read command of an invalid entry loads the identity
set into the window without reading the SRAM.

A command waits with ``o_pready`` low while the hardware uses the table and is
carried out in the first cycle in which the hardware does not. The hardware
uses the table in at most one cycle in three, so a command completes within
six cycles. A command and a burst's choice of set on the same entry within
DEC_LEAD cycles of each other meet in an order that is free. The window is
not changed by the hardware.

Training memory
^^^^^^^^^^^^^^^

Two banks of T_MAX symbols in flops. A write that completes in cycle a is
seen by a burst whose first beat is at the input port in cycle a + 1 or
later, as for every configuration register.

Reset
-----

While ``i_rst_n`` is low, ``o_m_tvalid``, ``o_rec_valid`` and ``o_irq`` are
low and ``o_pready`` is low, and input beats are ignored. Reset clears all
control state, queue pointers, counters, status, the interrupt enable and the
table's valid bits, and sets every configuration register to its reset value.
The training memory, the tap window and the SRAM contents are not cleared,
and no SRAM word is read before it is written. A burst that began before
reset ended is not resumed, and its later beats are beats with no open burst.
The first cycle with ``i_rst_n`` high accepts an input beat and an APB access.

Limitations
-----------

* Transmitter I/Q imbalance turns with the carrier offset and cannot be
  equalized ahead of carrier recovery.
* The least squares uses the training alone. R is block Toeplitz from sums
  that stay inside the training, so the edges of the training are weighted a
  little differently from an exact covariance.
