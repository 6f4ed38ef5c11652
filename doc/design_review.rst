Design review
=============

The architecture was reviewed before design work. Concrete cases were worked
through for ordinary operation, for limits, errors and mode changes, and for
the budgets. Each row gives the failing case found, its severity, the change
made and the test that covers it. Rows DR-15 to DR-17 were added after the
review.

A covering test is named as ``<test directory>/<test>``, relative to ``dv``,
and runs under ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - Bursts that start on every beat put 120 or more bursts in the 160-beat
       delay line while the per-burst queues held 54. A lost entry shifts every
       later result onto the wrong burst until reset.
     - serious
     - A start fewer than three cycles after the previous accepted start is a
       framing error and its burst is discarded. The queues hold 64 entries,
       every entry carries the burst sequence number, bcr_nco checks it at
       every pop and every queue has overflow assertions.
     - top/framing, unit/ingress/directed, unit/egress/onebeat_s15
   * - DR-02
     - One-beat bursts every three cycles with ``tready`` low for 250 cycles.
       A sync-decision queue emptied on the read side overflowed, and later
       bursts took other bursts' rotations.
     - serious
     - bcr_egress stores each decision in its burst's record slot as it
       arrives and discards the decision of a burst that kept no beat.
     - unit/egress/onebeat_s15, top/overrun
   * - DR-03
     - N = 256, M = 2, four-beat bursts every six cycles. Four windows were in
       the solver at once and one-beat windows produced lag sums faster than
       the slope loop could use them, so results missed the delay line.
     - serious
     - bcr_solve has two contexts, a job starts only when one is free, a pass
       lasts at least six cycles and a job checks its deadline when it starts.
     - unit/xcorr/sched, unit/solve/b2b_1, top/busy
   * - DR-04
     - N = 512, M = 16, a 16-beat burst followed by four more 16-beat bursts
       from new lasers. With one window store three of every four bursts fell
       back with reason busy.
     - serious
     - Two window slots and a job queue. At N = 512 and M = 16, one more
       burst in a run of bursts that start 65 or more cycles apart costs none
       of them its estimate when its window ends 3 or more cycles before the
       next burst of the run. The sustained rate is a stated limitation.
     - top/busy
   * - DR-05
     - 6 dB signal against noise judged by the ratio of lag 1 alone. Any
       threshold that rejects 98% of noise at N = 256 rejects about half the
       good 6 dB bursts at N = 512.
     - serious
     - The quality metric averages the coherence ratio over all M lags. A
       radix-16 divider in the last stages of each pass forms the quality
       ratio, and the threshold is compared with the ratio and its remainder
       when the result is pushed.
     - top/noise_zero, top/accuracy
   * - DR-06
     - Noiseless QPSK at (+-1 +-j)/sqrt(2). ``arg(sum y^4)/4`` is 1/8 turn, the
       CPE puts every symbol on an axis and the sync word cannot choose
       between two rotations.
     - serious
     - The group phase is ``angle(-S)/4``. The specification fixes the
       constellation and the sync-word bit mapping.
     - unit/cpe/static, top/smoke
   * - DR-07
     - A burst from source 3 followed by one from source 7. No output field
       named the source or the burst, so the burst tag of each symbol could
       not be checked.
     - serious
     - Every output beat carries the source ID, sequence number and
       first-beat flag, and the record carries the source ID.
     - top/back_to_back and the port tracker of every top-level test
   * - DR-08
     - The correlator's multiply, 128-lane tree and accumulate were budgeted
       at 4 cycles. With carry-propagate adders at 1.1 ns per level they take
       10, giving 84 beats against the 80-beat target.
     - serious
     - A carry-save reduction of partial products and lanes with one
       carry-propagate add per beat, and a CORDIC of two iterations per
       cycle. The back end has 19 cycles, 79 beats in all.
     - top/latency, unit/xcorr/latency
   * - DR-09
     - 16-lane build with S = 15. The sync word ends at beat 63, and the head
       of a burst waits for it in a 64-beat buffer, so bursts are dropped with
       ``tready`` high.
     - serious
     - bcr_pkg derives the buffer depth from S_MAX, LANES, the sync latency,
       32 beats of stall and the read pipeline (128 at 16 lanes), with an
       elaboration check in bcr_top.
     - top_l16/stall32, unit/egress/l16/stall32_s15
   * - DR-10
     - The sync word is written as four registers over eight or more cycles.
       A burst starting between the writes correlates against half an old and
       half a new word.
     - minor
     - The four registers are staged and take effect together when the last
       one is written.
     - top/sync_staged
   * - DR-11
     - An all-zero burst compared 0 < 0 and reported the sync word found.
     - minor
     - The word is absent when the best value is at or under the limit.
     - unit/sync/zero, top/noise_zero
   * - DR-12
     - Slips counted as a step close to a quarter turn never fire after a
       correct unwrap, and fire on normal drift if applied to principal
       values.
     - minor
     - The track is kept modulo one carrier turn, and a slip is suspected when
       a wrapped fourth-power step exceeds 3/8 turn.
     - unit/cpe/jump, unit/cpe/saturate
   * - DR-13
     - The 80-beat target was measured to the result push, while the fixed
       delay line puts the burst's first derotated symbol 153 beats after the
       window's last beat.
     - minor
     - The specification defines the point of application as the result in
       the NCO's queue and states the end-to-end latency separately.
     - top/latency
   * - DR-14
     - Gaussian noise at full scale, clipped to 10 bits, puts every sample on
       a corner. The fourth power is coherent and the quality metric passes
       all 100 noise bursts.
     - minor
     - No change to the metric. The specification lists the limitation and
       states the noise level of the robustness test.
     - top/noise_zero at the stated noise level, top/clipped for full-scale
       noise against the reference model
   * - DR-15
     - Sync offset 0, output stalled with burst A's last beat in the reserved
       entry. Burst B loses its first 20 beats, so it had no record slot and
       its decision was discarded. B's later beats are kept, and B's head then
       waits for a decision that never comes. The output hangs until reset.
     - serious
     - bcr_egress opens a burst's record slot when its first beat arrives,
       whether or not the beat is kept, stores the decision there and frees
       the slot at the last beat if no beat was kept. B comes out shortened
       and marked bad.
     - top/drop_first, unit/egress/drop20
   * - DR-16
     - N = 512, M = 16, a 40-symbol noise burst. Its window holds more than 2M
       symbols, and the noise coherence ratio of a short window is about 0.09,
       as high as a good 6 dB burst's. Such bursts pass the threshold, apply a
       random step and overwrite the source's good table entry.
     - serious
     - A window of fewer than 256 symbols, the shortest window the
       configuration allows, falls back with reason short, as does a window
       of 2M symbols or fewer.
     - top/short_noise
   * - DR-17
     - A burst ends with 20 valid lanes in its last beat. The output carried
       no lane count, so the receiver could not tell the 20 symbols from the
       44 unused lanes.
     - serious
     - Every output beat carries its valid-lane count in ``tuser``, and unused
       lanes are zero.
     - top/partial_lanes

Equalizer
---------

The Bursa-EQ plan was reviewed the same way before its design work. Each row
below gives the failing case, the change made and the test that covers it.
Rows EQ-DR-05 to EQ-DR-08 come from a later review of the code of both
blocks.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EQ-DR-01
     - T = 512, M = 16, K = 7: a 28 x 28 inverse with a reciprocal (table and
       Newton step) inside the loop from pivot to pivot takes 6 to 9 stages
       per pivot, about 310 cycles in all, past the 256-beat delay line.
     - serious
     - Division-free Gauss-Jordan elimination with each row renormalized by
       its own shift at every step, so a pivot takes a multiply, a subtract
       and a shift (3 cycles). The reciprocals of the final pivots follow the
       loop. The job length ACQ(T, M) and the delay line are derived from
       these budgets in ``bcr_eq_pkg`` with elaboration checks.
     - eq/top/latency (every set in the buffer 197 cycles after the
       training's last beat and the job ended at 200, against 224, with a
       228-beat delay line), eq/unit/gj/random_1 (result within GJ_LAT),
       every eq/top test (job start cycles against the model), make synth-eq
       (the elimination within the clock before layout)
   * - EQ-DR-02
     - Burst A trains on bank 0. Software switches to bank 1 and rewrites
       bank 0 while A's job still reads it. One beat in eight of P uses the
       wrong sequence, the residual still passes and a wrong set is applied
       and stored for the source.
     - serious
     - The burst's bank is copied into its training slot when the burst is
       admitted, so a later rewrite or switch never reaches a job.
     - eq/top/bank_switch, eq/unit/ingress/random_1
   * - EQ-DR-03
     - One-beat bursts three cycles apart behind a solved burst put up to 86
       bursts in the 256-beat line, and a queue of whole tap sets (1,344 bits
       each) would need about 120 kbit or overflow.
     - serious
     - Only descriptors are queued. Solved sets wait in a two-entry buffer,
       and the table write of a new set and the read of a fallback happen
       when the burst's descriptor is popped, in burst order.
     - eq/top/one_beat_train, eq/unit/solve/dense_1
   * - EQ-DR-04
     - The plan kept Bursa-CR's ``tuser`` and also put a 50-bit record in
       it. Connected port to port, the record is cut off or Bursa-CR's port
       must change.
     - serious
     - The output ports equal Bursa-CR's input ports. The record leaves on
       its own sideband with the burst's first beat.
     - every eq/top test (``o_rec`` on every burst), chain (the
       equalizer's output ports drive Bursa-CR's input ports)
   * - EQ-DR-05
     - bcr_eq_ingress held a second copy of the burst fields, training
       position and look-ahead stage of bcr_ingress beyond the shared framer,
       bcr_eq_regs a second copy of the APB handling of bcr_regs, and
       bcr_eq_top of the elaboration checks of bcr_top. A fix made in one copy
       could miss the other, and Bursa-TR would have added a third.
     - minor
     - The shared modules bcr_burst_front, bcr_apb_front and
       bcr_build_checks, used by both blocks, with every port cycle of both
       blocks unchanged. bcr_apb_front carries the APB protocol assertions.
       bcr_regs has since left bcr_apb_front, because it loads each request
       in the setup phase for its layout, and carries the same assertions
       itself.
     - every top, eq/top and chain test, unit/ingress/directed,
       eq/unit/ingress/random_1, eq/unit/regs/all
   * - EQ-DR-06
     - The top-level testbenches of both blocks and the chain testbench each
       had their own vector reader and APB requester.
     - minor
     - One testbench package, ``dv/common/tb_common_pkg.sv``, with the vector
       reader and an APB requester used by all three.
     - every top, eq/top and chain test
   * - EQ-DR-07
     - bcr_eq_cov delivers R and P in the last cycle that the job length
       allows. A pipeline stage added there later would end a job before its
       result.
     - minor
     - No slack is added, because a stage would change the job length of the
       interface specification. The microarchitecture states why none is
       needed, and the assertions ``a_r_in_time`` and ``a_p_in_time`` of
       bcr_eq_cov fail in the first cycle past each bound.
     - every eq/unit/cov and eq/top test
   * - EQ-DR-08
     - The chain test ran Bursa-EQ into Bursa-CR at 16 lanes only. A fault
       that shows only at 64 lanes at the joint of the two blocks, such as a
       lane index or a record field cut to the narrow build's width, would
       pass it.
     - minor
     - ``make chain-prod`` runs the production builds port to port, with
       Bursa-TR ahead of them, against the three models chained. It builds
       and runs in about a minute, outside CI, which runs the 16-lane
       chains.
     - chain3_prod (``make chain-prod``), chain, chain3

Bursa-TR
--------

The Bursa-TR plan was reviewed in the same way before its design began. Its
rows use the test names of ``dv/tr``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - TR-DR-01
     - A burst whose first symbol centre lies 0.3 sample after an input beat
       boundary. Lane 0's taps reach three samples into the beat before and
       the last lane's into the beat after, so 64 symbols with 8 taps need
       134 samples and a shifter over two beats fails at 5 of 128 alignments.
     - serious
     - The interpolator's window holds three consecutive input beats, and
       the output beat leaves with the newest of them, chosen per burst from
       m0 so that the drift and the taps stay inside the window.
     - tr/top/alignment, tr/top_l16/alignment, tr/unit/interp/sweep_reset,
       tr/unit/interp/l16 (every shift)
   * - TR-DR-02
     - W = 32 and L = 64 at the closest grant spacing. A burst is decided
       while the one before is still in the delay line, and a single set of
       per-burst state is overwritten, so a burst is resampled and scaled
       with the next burst's values.
     - serious
     - Timing hands a descriptor queue and a per-beat phase queue to the
       interpolator, sized in ``bcr_tr_pkg`` from the fixed delay, with
       overflow and underflow assertions. The gain travels in the
       descriptor and scales each beat's eight taps.
     - tr/top/closest, tr/top_l16/closest, tr/unit/timing/l16,
       tr/unit/interp/l16
   * - TR-DR-03
     - A 200-beat burst. Its one record left with the first beat, but the
       drift at the end and the drift-limit flag exist only after the last.
     - serious
     - A start record leaves with the first beat and an end record, with the
       drift and the limit flag, with the last.
     - tr/top/long_burst, tr/top_l16/long_burst, tr/top_l16/drift_limit
   * - TR-DR-04
     - 6 dB bursts at -12 dB and at 0 dB of nominal with Z rounded to 4 bits
       at a fixed scale. The weak burst rounds to zeros or the strong one
       clips, and both are missed.
     - serious
     - Z keeps 12 bits with its LSB at 2^9, set for the weakest level, and
       saturates only on clipped full-scale samples. The detection tests run
       at both level ends.
     - tr/top/levels, tr/top_l16/levels, tr/top_l16/clipped,
       tr/unit/detect/l16/levels_1
   * - TR-DR-05
     - 6 dB with 15 ps of DGD and equal power in both principal states. The
       trace tone falls to 0.12 of its size and the start symbol taken
       nearest the peak is wrong in 1.5 to 3% of bursts.
     - serious
     - The detector interpolates a fine position from the metric at the peak
       and its neighbours. The timing unit forms the 2x2 tone matrix and
       takes the phase from the trace where it is strong, from the
       determinant where it fades, with the fine position settling the
       determinant's half-symbol ambiguity and giving the phase when the
       tone is weak.
     - tr/top/dgd15, tr/top_l16/dgd15, tr/unit/timing/l16 (trace,
       determinant and weak beats)
   * - TR-DR-06
     - D = 64 at 6 dB with 340 ps/nm. The threshold that keeps noise windows
       under one detection in 1,000 sits at a ratio of about 0.45, above such
       a burst at a quarter-symbol offset (0.43).
     - serious
     - Production D is 128, and THR resets to a ratio of 0.342.
     - tr/top/disp340, tr/top_l16/disp340; the detection rate itself is a
       target of its own (Bursa-TR verification, Targets)
   * - TR-DR-07
     - The 16-lane build with D = 32. A candidate needs samples 62 past it,
       two beats ahead, not one.
     - minor
     - The look-ahead is ceil((2D - 2) / (2 LANES)) beats, checked at
       elaboration in bcr_tr_top and bcr_tr_detect.
     - every tr/top_l16 test, tr/unit/detect/l16
   * - TR-DR-08
     - A pattern write between a window's first beat and its threshold test.
       The window correlates against the old pattern and compares with the
       new threshold.
     - minor
     - Pattern, threshold, level and H are captured for each window at its
       span's first beat and carried with it. The pattern registers are a
       buffer committed in one cycle.
     - tr/top/settings_write, tr/top_l16/settings_write, tr/unit/regs
   * - TR-DR-09
     - Samples outside spans dropped before the delay line. The
       interpolator's edge taps read zeros or unwritten words after reset.
     - minor
     - Every input beat is written to the delay line and samples outside
       bursts are dropped at the output. A grant must arrive two beats before
       its span, so no output reads a beat from before a reset.
     - tr/top/reset_mid, tr/top_l16/reset_mid, tr/top_l16/rand_init,
       tr/unit/ingress
   * - TR-DR-10
     - Plan arithmetic. A window of +-128 symbols at half-symbol steps holds
       513 candidates, not 257, and H had no upper bound against the fixed
       delay.
     - minor
     - 4W + 1 candidates a window, and H from 1 to 8 within the pipeline
       budget of ``bcr_tr_pkg``.
     - tr/top/window_edges, tr/unit/detect/l16/edges_1, tr/unit/regs
       (SMOOTH range)
