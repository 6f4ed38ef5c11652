Bursa-TR interface specification
================================

Bursa-TR is the burst-mode timing recovery and burst detector ahead of
Bursa-EQ. It takes the ADC's continuous stream at two samples per symbol and
the MAC's grants, finds each granted burst's preamble in a search window
around the granted time, measures the burst's sampling phase and level,
resamples the burst to one sample per symbol at the symbol centres, scales it
to a programmed level and sends it out with its first symbol in lane 0 of its
first beat. The output ports are Bursa-EQ's input ports, so the blocks
connect port to port. The block has one clock and one synchronous active-low
reset. Neither stream has backpressure; the grant port has ``tready``.

Figures are given for the production build (LANES = 64, TR_W_MAX = 128,
TR_D = 128). Widths and constants that depend on the build are named after
the ``bcr_tr_pkg`` or ``bcr_pkg`` parameter that sets them. In what follows
L is a burst's length in symbols, W its search half-width, T0 its granted
time, D the pattern length TR_D, H the smoothing half-width and SPB = 2 LANES
the samples per beat and polarization. ``a // b`` is floor division and
``>>>`` an arithmetic shift (floor). A product or sum is exact unless a
rounding is stated.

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
   * - ``i_s_tvalid``, ``i_s_tdata``
     - in
     - 1, TR_BEAT_W (5,120)
     - input stream, SPB samples per polarization a beat
   * - ``i_g_tvalid``, ``i_g_tdata``, ``o_g_tready``
     - in, in, out
     - 1, TR_GRANT_W (64), 1
     - grants
   * - ``o_m_tvalid``, ``o_m_tdata``, ``o_m_tuser``, ``o_m_tlast``
     - out
     - 1, BEAT_W (2,560), TUSER_IN_W (16), 1
     - output stream, equal in width and meaning to Bursa-EQ's input ports
   * - ``o_srec_valid``, ``o_srec``
     - out
     - 1, TR_SREC_W (128)
     - start record, with the first output beat of each burst
   * - ``o_erec_valid``, ``o_erec``
     - out
     - 1, TR_EREC_W (40)
     - end record, with the last output beat of each burst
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
417 ps after it.

Time and the input stream
-------------------------

Sample n of polarization p is ``r_p(n) = I + jQ``, two 10-bit signed
numbers. Input beat b holds samples ``n = SPB b`` to ``SPB b + SPB - 1`` of
both polarizations, sample ``SPB b + s`` of X in ``x[s]`` and of Y in
``y[s]`` of ``tr_beat_t`` (each entry ``{q, i}``, ``i`` lowest). X occupies
bits 20 SPB - 1 : 0, sample s at bits 20 s + 19 : 20 s, and Y the bits above.
Sample 2t is at symbol time t, so beat b starts at symbol time ``LANES b``.

The block counts time in symbols. The beat at the input port in the first
cycle after reset is beat 0, and every later cycle holds the next beat. A
cycle with ``i_s_tvalid`` low holds a beat of zeros, which counts as a beat
and as a gap (counter GAPS). The timestamp of a beat is ``LANES b`` modulo
2^32, and beat indices are taken modulo 2^TR_BEAT_IDX_W. Every comparison of
two times or indices below is of their difference as a signed number of the
same width.

Grants
------

A grant is one 64-bit word: ``src`` in bits 7:0, the granted time T0 of the
burst's first symbol in 39:8, L in 55:40 and W in 63:56 (``tr_grant_t``). A
grant is taken in a cycle with ``i_g_tvalid`` and ``o_g_tready`` high.
``o_g_tready`` is high when the grant queue holds fewer than TR_GRANTS (16)
accepted grants, and low in reset and in the first cycle after it.

Each grant has a window of candidate start samples ``2(T0 - W)`` to
``2(T0 + W)`` (4W + 1 candidates), and a span of input beats from
``FB = (T0 - W - 2) // LANES`` to ``LB = (T0 + W + 4) // LANES + ceil(L / LANES)``,
which holds every sample that the burst's detection and output can read.
When a grant is taken, its checks run in this order and the first that fails
refuses it:

.. list-table::
   :header-rows: 1

   * - refusal
     - condition
     - counter, STATUS bit
   * - range
     - L < TR_L_MIN (D) or W < 1 or W > TR_W_MAX
     - REF_RANGE, 0
   * - late
     - ``FB - now < TR_GRANT_LEAD`` (2), where now is the index of the beat at
       the input port in the cycle the grant is taken
     - REF_LATE, 1
   * - order
     - ``T0 - T0_prev <= 0``
     - REF_ORDER, 2
   * - overlap
     - ``FB - LB_prev < TR_SPAN_GAP`` (3)
     - REF_OVERLAP, 3

T0_prev and LB_prev are those of the last accepted grant since reset; the
first grant after reset has no order or overlap check. A refused grant makes
no burst and changes no state but its counter and STATUS bit. An accepted
grant is counted in GRANTS, gets the next sequence number (zero for the first
after reset, modulo 2^TR_SEQ_W) and enters the queue. It leaves the queue in
the cycle after beat FB is at the input port, so a queue entry is free for
the grant taken in the cycle after that. Grants whose spans are TR_SPAN_GAP
beats apart are all served, and the output then holds at least two idle
beats between bursts.

Settings
--------

The threshold THR, the level LEVEL, the smoothing half-width H and the active
pattern are captured for a grant in the cycle in which beat FB is at the
input port. A register write that completes before that cycle is seen by the
burst, a later one is not. The pattern registers are a buffer: a write of 1
to PAT_COMMIT copies the whole buffer into the active pattern in one cycle,
so a window never sees half a pattern.

Pattern symbol k (0 to D-1) is held as 4 bits: bit 0 for I of X, bit 1 for Q
of X, bit 2 for I of Y and bit 3 for Q of Y, where 0 stands for +1 and 1 for
-1. ``d_k = (d_X,k, d_Y,k)`` has QPSK entries ``+-1 +-j``. For k = 1 to D-1
the weight is ``v_k = (conj(d_X,k-1) d_X,k + conj(d_Y,k-1) d_Y,k) / 2``, a
complex number with parts in -2 to 2 and ``|Re v_k| + |Im v_k| <= 2``.

Detection
---------

For every sample n:

* ``Z(n) = r_X(n-2)* r_X(n) + r_Y(n-2)* r_Y(n)``, its real and imaginary
  parts each rounded as ``(v + 2^(TR_Z_SHIFT-1)) >>> TR_Z_SHIFT`` with
  TR_Z_SHIFT = 9 and saturated to TR_Z_W = 12 bits.
* ``e(n) = (|r_X(n)|^2 + |r_Y(n)|^2 + 2^(TR_Z_SHIFT-1)) >> TR_Z_SHIFT``
  (TR_ES_W = 12 bits).

For every candidate n of the window:

* ``C(n) = sum over k = 1..D-1 of conj(v_k) Z(n + 2k)`` (TR_C_W bits a
  part).
* ``E(n) = sum over k = 0..D-1 of e(n + 2k)`` (TR_E_W bits).
* ``P(n) = (Re C(n))^2 + (Im C(n))^2`` (TR_MET_W bits).

The peak n* is the candidate of the window with the largest P, the earliest
of equal ones. The burst is found when ``P(n*) > 0`` and
``P(n*) 2^16 >= THR E(n*)^2``. Otherwise it is not found. At the nominal
level (below) a burst's ``|C| / E`` is close to 1, so THR is the square of
the accepted ratio with 16 fraction bits.

The fine position refines n* from the metric at the neighbouring candidates
``n* - 1`` and ``n* + 1``, which are computed whether or not they lie in the
window: ``num = P(n*+1) - P(n*-1)``, ``den = 2 (2 P(n*) - P(n*-1) - P(n*+1))``.
The fine offset u, in 2^-TR_FINE_FRAC sample (1/32), is 0 when ``den <= 0``,
else ``sign(num) min(16, floor(32 |num| / den))``. The fine position is
``x = 32 n* + u`` in 1/32 sample, that is 1/64 symbol.

Clock tone
----------

For every input beat b the block forms ten sums over the samples n of the
beat, where ``n + 1`` of the beat's last sample is the first sample of beat
b + 1, and even and odd refer to n:

.. list-table::
   :header-rows: 1

   * - field
     - sum over the beat
   * - ``s11e``, ``s11o``
     - ``|r_X(n)|^2`` over even, odd n
   * - ``s22e``, ``s22o``
     - ``|r_Y(n)|^2`` over even, odd n
   * - ``s12r + j s12i``
     - ``(-1)^n r_X(n) conj(r_Y(n))``
   * - ``h11``
     - ``(-1)^n Re(r_X(n) conj(r_X(n+1)))``
   * - ``h22``
     - ``(-1)^n Re(r_Y(n) conj(r_Y(n+1)))``
   * - ``h12r + j h12i``
     - ``(-1)^n (r_X(n) conj(r_Y(n+1)) + r_X(n+1) conj(r_Y(n)))``

With S = sum of ``(-1)^n r(n) r(n)^H`` and Hm = sum of ``(-1)^n`` times the
Hermitian part of ``r(n) r(n+1)^H``, the tone matrix is
``Q = S + j eta Hm``. Its trace is the clock tone of both polarizations in
Lee's form of the square-law estimator, and its determinant carries twice the
phase without the fading of the trace under differential group delay.

Smoothing, phase and drift
--------------------------

A found burst's beats are ``B = n* // SPB`` to ``B + J - 1`` with
``J = ceil(L / LANES)``. For each of them, b, the ten fields are summed over
the beats ``b - H`` to ``b + H`` that are burst beats (TR_TSUM_W bits), and
``A = s11e + s11o + s22e + s22o`` of those sums. With
``sh = max(0, bitlen(A) - TR_NORM_W)``, TR_NORM_W = 20 and bitlen the
position of the highest set bit plus one:

* ``S11 = (s11e - s11o) >>> sh``, ``S22 = (s22e - s22o) >>> sh``,
  ``a = s12r >>> sh``, ``b = s12i >>> sh``, ``An = A >> sh``
* ``e11 = (TR_ETA (h11 >>> sh) + 2^11) >>> 12``, the same for ``e22`` from
  h22, and ``c = (TR_ETA (h12r >>> sh) + 2^12) >>> 13``,
  ``d = (TR_ETA (h12i >>> sh) + 2^12) >>> 13`` (TR_ETA = 4,096, which is
  eta = 1.0 with 12 fraction bits)
* trace ``t = (S11 + S22) + j (e11 + e22)``
* determinant ``det = S11 S22 - e11 e22 - a^2 - b^2 + c^2 + d^2 + j (S11 e22 + e11 S22 - 2 a c - 2 b d)``,
  each part then taken as ``>>> TR_DET_SHIFT`` (21) and saturated to
  TR_CORDIC_IN_W = 24 bits.

The CORDIC of the Bursa-CR interface specification (Angles), with a 24-bit
input, TR_CORDIC_W = 26 bits inside and 16 iterations, gives the magnitude
and angle ``mt, at`` of t and ``md, ad`` of det (one turn is 2^24).

* The trace is strong when ``mt^2 >= TR_K_TRACE md 2^(TR_DET_SHIFT - TR_K_TRACE_FRAC)``
  (TR_K_TRACE = 26 with 4 fraction bits).
* The tone is weak when
  ``mt^2 + TR_K_TRACE md 2^(TR_DET_SHIFT - TR_K_TRACE_FRAC) < (TR_K_WEAK An^2) >> 16``
  (TR_K_WEAK = 16).

Phases are in 2^-16 symbol (TR_PHI_FRAC). The phase from the trace is
``pt = (at mod 2^24) >> 8`` taken as a signed 16-bit number. The
determinant gives ``p1 = (ad mod 2^24) >> 9`` and ``p2 = p1 + 2^15``, as
signed 16-bit numbers. Of the two, the one nearer the reference (smaller
``|wrap16(p - ref)|``, p1 when equal) is taken, where wrap16 takes the low 16
bits of a difference as a signed number.

The reference of the first beat B is the fine position's phase
``pref = ((x mod 64) << 10)`` as a signed 16-bit number. The first phase is
``Phi_B = pref`` when the tone is weak, ``pt`` when the trace is strong, and
the nearer of p1 and p2 to pref otherwise, sign-extended to TR_PHI_W = 18
bits. For each later beat b the reference is ``Phi_(b-1)``. When the tone is
weak, ``Phi_b = Phi_(b-1)``. Otherwise, with p from the trace or the nearer
determinant phase, ``Phi_b = Phi_(b-1) + wrap16(p - Phi_(b-1))`` limited to
``Phi_B - 2^16`` and ``Phi_B + 2^16``. A beat whose phase was limited sets the
burst's drift-limit flag. The drift of beat b is ``Phi_b - Phi_B``.

Start symbol, position and gain
-------------------------------

The burst's first symbol is at symbol time
``m0 = ((x << 10) - Phi_B + 2^15) >> 16`` (x in 1/64 symbol, so
``x << 10`` is in 2^-16 symbol), modulo 2^32: the symbol whose centre, by the
tone's phase, lies nearest the fine position. Output symbol k of the burst,
in output beat ``j = k // LANES``, lane ``i = k mod LANES``, is interpolated
at sample ``2 m0 + 2 k + 2 Phi_(B+j)``. Its output beats leave with input
beat ``g_j = (2 m0 + 6) // SPB + 1 + j`` (Port timing).

Per output beat, ``pos = 128 m0 + ((Phi_(B+j) + 2^8) >>> 9)`` in 1/64
sample, the phase index is ``ph = pos mod 64`` and the shift is
``sh_j = (pos >>> 6) - 3 - SPB (g_0 - 2)``, which lies in 0 to
TR_SHIFT_MAX. Let w be the 3 SPB samples of input beats ``g_j - 2``,
``g_j - 1`` and ``g_j`` in order. Lane i of output beat j is, for each of
I and Q of X and Y:

``y = sat10((sum over t = 0..7 of cg_t w[sh_j + 2 i + t] + 2^9) >>> 10)``

with ``cg_t = (h[ph][t] G + 2^11) >>> 12``, h the coefficient table and G the
burst's gain. sat10 clamps to -512 to 511.

The coefficient table (``bcr_tr_coef_pkg``, generated by
``rtl/gen/bcr_tr_coef_gen.py``) holds TR_PH = 64 phases of 8 taps of
TR_COEF_W = 12 bits, ``h[p][t] = round(1024 sinc(x) w(x))`` at
``x = t - 3 - p / 64``, w the Kaiser window ``I0(5 sqrt(1 - (x/4)^2)) / I0(5)``
(zero for ``|x| >= 4``) and round to nearest with halves away from zero.
Phase 0 is the unit impulse at tap 3.

The gain comes from the energy at the peak, ``E = E(n*)``, and LEVEL, the
wanted rms of each real part of an output symbol:
``G = LEVEL sqrt(D / 128) / sqrt(E)`` with 12 fraction bits, so G is 1.0 at
the nominal input level and LEVEL 128. It is formed bit for bit as follows.

1. ``k = bitlen(E)``, ``a = (20 - k) // 2``, ``m = E << 2a``, so
   ``2^18 <= m < 2^20``.
2. ``y0 = RSQ[m >> 14]``, with ``RSQ[i] = round(2^25 / sqrt((i + 0.5) 2^14))``
   for i = 16 to 63 (table in ``bcr_tr_coef_pkg``).
3. ``y1 = (y0 (3 2^50 - m y0^2)) >> 51``, one Newton step.
4. ``G = min(2^16 - 1, (LEVEL y1 2^a) >> (13 + s))``, with s = 0 for
   D = 128 and s = 1 for D = 32.

A burst that is not found gets ``m0 = T0``, every ``Phi_b = 0``,
G = 1.0 (4,096), found 0, and zero offset, phase, drift and flag.

The nominal input level is an rms of 128 for each real part of a sample, so
``E`` is about 16,384 at the nominal level and 1,024 at 12 dB below it.

Output stream
-------------

A burst leaves as ``J = ceil(L / LANES)`` beats in consecutive cycles, output
beat j with input beat g_j (Port timing). Every beat carries the burst's
source in ``src``. The first has ``start`` set. The last has ``tlast`` set and
``lanes`` equal to ``L - (J - 1) LANES``, and its lanes from ``lanes`` up are
zero. Every other beat has ``lanes`` equal to LANES. In a cycle without a
burst beat, ``o_m_tvalid``, ``o_m_tdata``, ``o_m_tuser`` and ``o_m_tlast`` are
zero. Samples outside bursts are never sent.

Records
-------

``o_srec_valid`` is high with each burst's first output beat and
``o_erec_valid`` with its last (both in one cycle for a one-beat burst). Each
record is zero when its valid is low. The fields are those of ``tr_srec_t``
and ``tr_erec_t``, ``seq`` lowest, zero-padded to a whole byte (TR_SREC_W is
128 and TR_EREC_W is 40).

.. list-table::
   :header-rows: 1

   * - record
     - bits (production)
     - field
     - meaning
   * - start
     - 7:0
     - ``seq``
     - sequence number of the grant (TR_SEQ_W bits)
   * - start
     - 15:8
     - ``src``
     - source ID
   * - start
     - 16
     - ``found``
     - the burst was found
   * - start
     - 34:17
     - ``offset``
     - ``((m0 - T0) << 8) + (Phi_B >>> 8)`` saturated to TR_OFF_W (18) bits:
       found start minus granted time, in 1/256 symbol
   * - start
     - 50:35
     - ``phase``
     - ``Phi_B``, 16 bits, in 2^-16 symbol
   * - start
     - 92:51
     - ``metric``
     - ``P(n*)`` (TR_MET_W bits, zero when not found)
   * - start
     - 111:93
     - ``energy``
     - ``E(n*)`` (TR_E_W bits, zero when not found)
   * - start
     - 127:112
     - ``gain``
     - G
   * - end
     - 7:0
     - ``seq``
     - as in the start record
   * - end
     - 15:8
     - ``src``
     - as in the start record
   * - end
     - 33:16
     - ``drift``
     - drift of beat ``B + J - 1``, TR_PHI_W (18) bits, in 2^-16 symbol
   * - end
     - 34
     - ``limit``
     - the drift limit was reached in the burst

Builds with another TR_D have other TR_MET_W and TR_E_W, which move the fields
above ``metric``.

Port timing
-----------

Let ``cyc(b)`` be the cycle in which input beat b is at the input port.
Output beat j of a burst leaves in cycle ``cyc(g_j) + TR_LATENCY``, with
TR_LATENCY from ``bcr_tr_pkg`` (56 in the production build, 53 to 56 in the others). A symbol's input beat is the beat that holds
its sample ``floor(2 m0 + 2 k + 2 Phi_(B+j))``, and every symbol leaves at
most TR_LATENCY + 2 cycles after it. The output carries no beat of a grant
taken before the last reset.

Registers
---------

The APB4 port has no wait states. The C header ``include/bcr_tr_regs.h`` is
generated from the table below by ``dv/regs/gen_tr_header.py``, and ``make
header`` checks that it is current. A write with ``i_pstrb`` other than
``4'hf``, to a read-only register, to an unmapped or unaligned address, of an
illegal value or with a reserved bit set returns ``o_pslverr`` and changes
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
     - 0x4254_0001
     - block code ``BT``, major 0, minor 1
   * - 0x004
     - PARAMS
     - RO
     - 31:0
     -
     - LANES in 7:0, TR_W_MAX in 15:8, D in 23:16
   * - 0x008
     - THR
     - RW
     - 15:0
     - 0x1E00
     - detection threshold, 16 fraction bits
   * - 0x00C
     - LEVEL
     - RW
     - 8:0
     - 128
     - output level, 1 to 511
   * - 0x010
     - SMOOTH
     - RW
     - 3:0
     - 8
     - smoothing half-width H, 1 to 8
   * - 0x014
     - PAT_COMMIT
     - WO
     - 0
     -
     - a write of 1 copies the pattern buffer into the active pattern; reads
       zero
   * - 0x018
     - TIME
     - RO
     - 31:0
     - 0
     - timestamp of the beat at the input port in the cycle the read
       completes
   * - 0x020
     - STATUS
     - W1C
     - 6:0
     - 0
     - sticky events: 0 REF_RANGE, 1 REF_LATE, 2 REF_ORDER, 3 REF_OVERLAP,
       4 NOT_FOUND, 5 LIMIT, 6 GAP
   * - 0x024
     - IRQ_EN
     - RW
     - 6:0
     - 0
     - interrupt enable per STATUS bit
   * - 0x100 to 0x120
     - counters
     - RO
     - 31:0
     - 0
     - GRANTS, REF_RANGE, REF_LATE, REF_ORDER, REF_OVERLAP, FOUND,
       NOT_FOUND, LIMIT, GAPS, in that order, each counting modulo 2^32
   * - 0x400 + 4w
     - PATTERN
     - RW
     - 31:0
     - 0
     - word w of the pattern buffer, w = 0 to D/8 - 1, symbol 8w + s in bits
       4s+3:4s

``o_irq`` is high while any STATUS bit is set whose enable is set. A STATUS
bit set by an event in the cycle of a W1C write that clears it stays set. A
write of 0 to PAT_COMMIT is legal and does nothing.

Events are counted as follows. GRANTS and the four refusals count each grant
once, within 4 cycles of the cycle it is taken. FOUND or NOT_FOUND counts each
accepted grant once, by the cycle of its first output beat. LIMIT counts a
burst whose drift limit was reached, in the cycle of its last output beat.
GAPS counts each cycle out of reset with ``i_s_tvalid`` low, within 4 cycles.
A read of a counter or of STATUS within 8 cycles of an event that changes it
may return the value before or after the event.

Reset
-----

Reset clears all control state: the grant queue, the previous grant's
reference, the sequence number, the counters, STATUS, IRQ_EN and the
configuration, which return to their reset values. The pattern buffer and the
active pattern are cleared to zero. No grant and no APB access is accepted
while ``i_rst_n`` is low. In the first cycle of a reset the registered outputs
show what the edge before it loaded, and from the cycle after it they are idle,
except ``o_g_tready``, which is low in every cycle of a reset. Every input beat
is written to the delay line, and no output beat reads a beat from before the
last reset.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - figure
   * - throughput
     - one input beat each cycle without a stop; one output beat per cycle
       within bursts; grants whose spans are three beats apart all served,
       every build
   * - latency
     - every symbol leaves at most 64 cycles after its input beat at W = 128,
       D = 128, H = 8
   * - detection
     - D = 128, 1,000 bursts at 6 dB, arrival uniform within +-128 symbols,
       levels -12 to 0 dB of nominal: at least 999 found with the exact start
       symbol; 1,000 windows of noise alone at the same levels: at most 1
       found
   * - timing accuracy
     - 200 bursts at 8, 12 and 16 dB: timing error std of the RTL within 10%
       of the double-precision model of the same estimator, mean within 0.02
       symbol
   * - end to end
     - 200 bursts at 12 and 16 dB, T = 256, M = 16: Bursa-EQ's double model on
       the output within 0.5 dB of output SNR of the same model on ideally
       timed symbols, also at 20 ppm sampling clock offset over 200-beat
       bursts
   * - level
     - output rms within 0.5 dB of LEVEL for bursts from -12 to 0 dB of the
       nominal level
   * - clock
     - ASAP7, 480 MHz, no negative slack at WC and BC after layout
