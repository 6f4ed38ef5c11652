Bursa-EQ verification
=====================

Bursa-EQ is checked against one reference model, written from the Bursa-EQ
interface specification in ``dv/eq/model``. Its bit-accurate stage functions
(``eqref.py``) give every unit's expected values, and its cycle model
(``eqmodel.py``) gives every output beat, record, job start and APB response
of the top-level tests. The model is checked on its own by ``make model``
against independent computations (float sums, ``numpy.linalg.solve`` for the
taps, exact division for the reciprocal, noiseless tones for the step, and
convolution for the filter), and the double-precision model of the same
algorithm is checked against the known-channel MMSE equalizer on a mild
channel at 20 dB.

Every test below runs in both simulators and prints ``PASS <name>
checks=<n>`` only when it compared n items and found no difference. ``make
test`` and CI run them like the tests of Bursa-CR (Verification, CI targets):
all in the team simulator, and in Verilator those of the production builds.
The Verilator runs of the other builds are left to ``make test-verilator``,
and the 200-burst accuracy tests (``dv/eq/top/long.txt``) and every test but
the first of each other build to ``make test-long``.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - directory under ``dv/eq/unit``
     - unit
     - stimulus and checks
   * - ``ingress`` (with ``l16``, ``k3``, ``k15``, ``m4``)
     - bcr_eq_ingress
     - framing errors of every kind, partial last beats, one-beat bursts,
       short bursts, reset in mid-burst, slot and bank changes, store reads
       of both slots; every delay-line beat, descriptor, training report
       (cycle exact), store word and reference. The framing comes from the
       model. The unit's own report cycles are taken from the
       microarchitecture's boundary table.
   * - ``foe`` (with ``l16``, ``m4``)
     - bcr_eq_foe
     - jobs with channel offsets, noise, zeros, full scale, offsets near
       half the baud rate, every M and T, and a job in the first cycle after
       reset from a random start state; every step w against
       ``eqref.foe_step`` and its cycle against its bound
   * - ``cov`` (with ``l16``, ``k3``)
     - bcr_eq_cov
     - every R and P value, E_t, the read stream and the pulse cycles
       against ``eqref``, with w at its earliest and latest cycles
   * - ``gj``, ``gj/recip``, ``taps`` (with ``k3``)
     - bcr_eq_gj, bcr_eq_taps
     - every field of the elimination result, every reciprocal of an 18-bit
       pivot, and the taps, fit and quality against ``eqref``, with zero,
       singular, diagonal and full-scale R and threshold edges
   * - ``solve`` (with ``m4``)
     - bcr_eq_solve
     - job starts, drops and slot releases cycle by cycle against
       ``eqmodel.schedule``, the choice of set, the table and its APB port,
       reset in mid-traffic. The arithmetic modules are replaced by
       stand-ins with a programmable latency.
   * - ``fir`` (with ``l16``, ``k15``)
     - bcr_eq_fir
     - every output beat, cycle, ``tuser`` field and record against
       ``eqref.fir``, bank switches at burst boundaries, saturation
   * - ``regs`` (with ``k15``)
     - bcr_eq_regs
     - every register and field, PSLVERR, W1C, the interrupt, counters and
       the table handshake, against a register model written from the
       specification's register table

Top-level tests
---------------

The top-level testbench (``dv/eq/top``) drives the ports cycle by cycle from
vectors that the scenario generator writes through the model at build time.
It compares every output beat, ``tuser`` field and ``tlast`` at its exact
cycle, every record, every job start (the top's ``job_valid`` and
``job.seq``), and every APB response. Its own assertions check that output
bursts are well formed, that idle cycles carry zeros and that the outputs are
low in reset. The channel generator (``channel.py``) draws each burst's Jones
matrix, DGD, dispersion, receiver I/Q skew and imbalance, offset, linewidth
and noise.

.. list-table::
   :header-rows: 1

   * - test
     - what it exercises
   * - smoke
     - a few channel bursts, trained and filtered
   * - throughput
     - bursts two idle beats apart, long and short
   * - short_bursts
     - bursts shorter than the training, one-beat bursts, bursts between T
       and T + H symbols
   * - partial_b2b
     - partial last beats back to back with another source
   * - framing
     - every framing error
   * - busy_deadline
     - waiting jobs at the drop rule's cycle and one cycle either side
   * - fallback
     - noise and all-zero bursts falling back to the stored set and to the
       identity set
   * - stored_reuse
     - a reliable set written to the table and used by a later fallback of
       the same source
   * - apb_table
     - table reads, writes and invalidations during traffic
   * - bank_switch
     - a training-bank switch and a rewrite of the old bank while a job
       still uses it (EQ-DR-02)
   * - pol_swap
     - a channel that swaps X and Y
   * - offsets
     - +-3 GHz, +-3.84 GHz and near +-baud/2
   * - clipped
     - full-scale clipped samples
   * - reset_mid
     - reset in mid-burst, and an APB access and a burst in the first cycle
       after reset
   * - reset_pulse
     - a reset of one cycle in the cycle in which the first beat of a
       six-beat burst trained at T = 64 and M = 1 leaves, and a five-beat
       burst in the first cycle after it
   * - reset_sweep
     - resets of one cycle at every offset from 10 cycles before the first
       output beat of such a burst to 10 cycles after its last, each with a
       burst and a TRAIN read in the first cycle after it. The burst after the
       reset is short or trained at the reset values, and the reset finds the
       filter's set cleared by an earlier reset or left by the burst before.
   * - reset_job_sweep
     - a trained burst at T = 512 and M = 16 with a short burst and a second
       trained burst waiting behind it, and a reset of one cycle at every
       offset from its first beat to two cycles past its set choice
       (EQ_DELAY_LIMIT + 2), which covers its training, its job's start and
       end and the second burst's drop. The same three bursts follow from the
       first cycle after the reset. Four more episodes have a reset of two
       cycles, at the first beat, the job's start, the job's end and the set
       choice. A job due in the first cycle of a reset starts in that cycle
       and is not resumed.
   * - one_beat_train
     - one-beat bursts three cycles apart behind a solved burst (EQ-DR-03)
   * - apb_regs, counters_irq
     - every register, illegal values, counters, STATUS, IRQ_EN and the
       interrupt
   * - random, random_seed2
     - long random mixes

The builds ``top_l16``, ``top_k3``, ``top_k15`` (16 lanes, NTAPS 15,
T_MAX 256), ``top_t256`` and ``top_m4`` run smoke, throughput, short_bursts
and random at their own parameters. The record is checked on every burst of
every test (EQ-DR-04).

Accuracy
--------

The tests acc_snr8, acc_snr12 and acc_snr16 in ``dv/eq/top`` measure the
accuracy target of the Bursa-EQ architecture (Targets) on the production
build. Each runs 200 bursts at one SNR with T = 256 and M = 16, written to
TRAIN before the first burst, and AMP, LAMBDA and THR at their reset values.
Every burst carries the training of bank 0 and 2,048 random QPSK payload
symbols, and its channel is drawn anew by ``channel.py`` over the ranges of
the architecture's accuracy channel (Jones matrix uniform on the Poincare
sphere with a random common phase, DGD, residual dispersion, receiver I/Q
skew and imbalance, offset, 100 kHz linewidth, 30.72 GBaud). First beats are
spaced so that every burst finds the engine idle.

These five tests are in ``dv/eq/top/long.txt`` and run under ``make
test-long``, outside CI. CI runs acc_short in their place: 50 bursts at
12 dB with T = 256 and M = 16, checked by ``eqaccuracy.py`` with the limits of
acc_snr12 below, so that a difference between the RTL and the
double-precision model still fails CI.

The testbench checks every beat and record against the cycle model as in the
other tests. With ``+dump`` it also writes every output beat and record to
the test's folder, and the post-command ``eqaccuracy.py`` computes the output
SNR of each burst from those beats. It computes the same figure for the
double-precision model (``eqfloat.py``) on the same received samples and for
the known-channel MMSE equalizer with 7 taps (``mmse.py``), which is given
the channel's response and noise level. The SNR is taken over the 2,048
payload symbols after the true carrier of the channel (offset and laser phase
walk, not an estimate) is removed and one complex gain per polarization is
fitted. The mean over the bursts is taken in dB. A missing, short or
unreadable dump fails the test, and so does a fallback in any burst at 12 dB
or more. A fallback at 8 dB would be counted and printed.

.. list-table::
   :header-rows: 1

   * - rule
     - limit
     - tests
   * - mean SNR of the RTL minus that of the double-precision model
     - within 0.3 dB
     - acc_snr8, acc_snr12, acc_snr16
   * - mean SNR of the MMSE equalizer minus that of the double-precision
       model
     - within 1.0 dB
     - acc_snr12, acc_snr16
   * - fallbacks
     - none
     - acc_snr12, acc_snr16, acc_t128, acc_t512

The figures below were measured with seed 1 in both simulators by
``tools/run_tests.py --coverage 'eq/top/acc_*'``, the runner that
``make test TESTS='eq/top/acc_*'`` called while the tests were in
``tests.txt`` (now ``make test-long TESTS='eq/top/acc_*'``). Both simulators
wrote identical
dumps, so they give the same figures. The record of every burst in the five
tests shows a new set.

.. list-table::
   :header-rows: 1

   * - test
     - SNR (dB)
     - T
     - RTL (dB)
     - double (dB)
     - MMSE (dB)
     - RTL - double (dB)
     - MMSE - double (dB)
   * - acc_snr8
     - 8
     - 256
     - 7.03
     - 7.03
     - 7.61
     - -0.001
     - +0.578
   * - acc_snr12
     - 12
     - 256
     - 10.57
     - 10.57
     - 11.13
     - -0.001
     - +0.559
   * - acc_snr16
     - 16
     - 256
     - 13.68
     - 13.68
     - 14.20
     - -0.002
     - +0.521
   * - acc_t128
     - 12
     - 128
     - 10.12
     - 10.12
     - 11.20
     - -0.001
     - +1.079
   * - acc_t512
     - 12
     - 512
     - 10.91
     - 10.91
     - 11.16
     - -0.001
     - +0.255

acc_t128 and acc_t512 give the output SNR against T at 12 dB as a report
without a limit, with acc_snr12 as the point at T = 256. Each test draws its
own 200 channels, so the MMSE column shows how far the draws of the three
tests differ.

The report script was also run on two copies of the acc_snr16 dump, each with
a deliberate test bug. With every output symbol cut to a multiple of 16 it
failed the first rule at -0.505 dB, and with the dump cut short inside a
burst it failed as short.

Targets
-------

The tests latency, sustained and robust measure the latency, throughput and
robustness targets of the Bursa-EQ architecture (Targets) against the rules
of the interface specification (Admission, jobs and busy). Each compares
every beat, record and job start with the cycle model as the other tests do.
The generator also writes ``exp_measure.txt``, which sorts the bursts into
groups and gives, from the model's schedule, the cycle in which each job
ends and the kind and reason of each record. With ``+measure`` the module
``tb_eq_measure``, bound into the testbench, watches two internal signals:
the push of a solved set into the buffer of bcr_eq_table (``i_res_valid``
with ``i_res.seq``) and the job end of bcr_eq_sched (``o_job_end``), the
cycle in which the engine frees.

A set counts as decided from the cycle after its push. Every job end must
fall in the model's cycle x + ACQ, every push inside its own job, and two
pushes of one group at least ACQ cycles apart. For a burst that finds the
engine idle, latency is counted from the last beat of its training
(c + TB - 1), and the job end must come ELIGIBLE_LAT + ACQ cycles after it.
Every record must carry the model's kind and reason, and the testbench
counts them by group.

.. list-table::
   :header-rows: 1

   * - test
     - what it measures
     - figure seen
   * - latency
     - 30 channel bursts at T = 512 and M = 16, then 15 at T = 256 written
       to TRAIN, with random payloads up to 6 beats, sources, offsets and
       SNR from 10 to 30 dB, each spaced to find the engine idle. Fails when
       a set or job end at T = 512 comes more than 224 cycles after the
       training, when a job end differs from ELIGIBLE_LAT + ACQ, or when
       EQ_DELAY_BEATS exceeds 256.
     - T = 512: set in the buffer after 197 cycles and job end after 200 in
       every burst. T = 256: 169 and 172. Delay line 228 beats.
   * - sustained
     - 12 trained bursts one ACQ apart, where the sets must come exactly one
       every ACQ cycles, then 20 bursts ACQ - 2 apart, then trained bursts
       two idle beats apart for about 12 ACQ. Runs in every build.
     - production: 1/196.0 paced, 2 of 20 busy at ACQ - 2, and 12 of 181
       bursts solved at 1/208.0 two beats apart, the other 169 busy
   * - robust
     - a reliable set stored for sources 20 to 23, then 100 bursts of
       Gaussian noise (sigma 16 to 400 per tributary) and 100 all-zero
       bursts of T + H to T + H + 127 symbols, mixed, each finding the
       engine idle. Fails when fewer than 98 of either kind take the stored
       set with reason quality.
     - noise 100 of 100, zeros 100 of 100

The sustained test gives these figures in the other builds. The latency
column is that of the paced bursts, set in the buffer and job end.

.. list-table::
   :header-rows: 1

   * - build
     - ACQ
     - latency
     - paced
     - ACQ - 2 apart, busy
     - two beats apart, solved
   * - ``top``
     - 196
     - 197, 200
     - 1/196.0
     - 2 of 20
     - 12 of 181 at 1/208.0
   * - ``top_l16``
     - 542
     - 544, 546
     - 1/542.0
     - 2 of 20
     - 12 of 176 at 1/555.0
   * - ``top_k3``
     - 150
     - 148, 154
     - 1/150.0
     - 2 of 20
     - 11 of 139 at 1/169.0
   * - ``top_k15``
     - 522
     - 525, 526
     - 1/522.0
     - 2 of 20
     - 12 of 299 at 1/525.0
   * - ``top_t256``
     - 168
     - 169, 172
     - 1/168.0
     - 2 of 20
     - 12 of 224 at 1/171.0
   * - ``top_m4``
     - 196
     - 197, 200
     - 1/196.0
     - 2 of 20
     - 12 of 181 at 1/208.0

All figures were measured by ``make test TESTS='eq/top/latency eq/top/robust
eq/*/sustained'`` with seed 1, and both simulators gave the same ones.

The job ends exactly ELIGIBLE_LAT + ACQ cycles after the training in every
build, but the set reaches the buffer 1 to 6 cycles earlier (3 in
production), because the taps finish inside W_LAT. The specification's
figure is therefore met as a bound on the set. Bursts two idle beats apart
are solved at less than 1/ACQ, as the model's schedule gives, because a
burst waiting in the second slot is dropped once its deadline rule fails and
the engine then waits for the next admitted burst to become eligible. The
rate of 1/ACQ is reached only when bursts come one ACQ apart.

Two copies of the RTL, each with one deliberate test bug, were run against
these tests in the simulator: a job one cycle longer in bcr_eq_sched failed
latency at the first job end, and a set applied as new whatever its fit in
bcr_eq_table failed robust with 0 of 100 of each kind.

Mutants
-------

Rows m31 to m50 of the mutant table (``dv/mutants/table.rst``) are drawn over
the equalizer's units with ``dv/mutants/draw.sh eq1 20 dv/mutants/table.csv
bcr_eq_``, half in control lines, and every one is killed by its test
(``make mutants``). Row m40 survived its first test, so the coarse offset
testbench gained ``reset_first``, a job in the first cycle after reset from a
random start state, which kills it.

Formal proof
------------

``formal/eq_ingress/eq_ingress.sby`` proves bcr_eq_ingress at 8 lanes,
NTAPS 3, T_MAX 64 and M_MAX 4, with DELAY set to 6 so that a beat leaves the
delay line 6 cycles after the input port (a 4-word line in one bank). The
RAMs are the flop model of ``bcr_ram_1r1w`` that the Bursa-CR ingress proof
uses. The training store is replaced by a stand-in without storage that
keeps the range check on training writes. Its read side drives only outputs
that the proof does not check, and the store's own checks are named
properties that the proof reader does not accept. The proof starts in reset,
T takes every legal value (only 64 at T_MAX 64, so TB is 8) and every other
input is free.

The checker ``bcr_eq_ingress_sva`` models the framing at the input port from
the specification and compares the outputs with it in every cycle.

.. list-table::
   :header-rows: 1

   * - property
     - assertions
   * - every kept beat leaves the delay line once, DELAY cycles after the
       port, with its data and in order, and nothing else leaves it
     - ``a_line_valid``, ``a_line_data``
   * - first, last, lane count, truncation, source and sequence number of
       every delay-line beat are those of its own burst
     - ``a_line_side``
   * - one descriptor per accepted start, in cycle c + 2, with its timestamp,
       settings, source, sequence number, admission and slot
     - ``a_desc_valid``, ``a_desc``
   * - accepted starts are 3 or more cycles apart
     - ``a_desc_spacing``
   * - exactly one training report per accepted burst, in the cycle of the
       microarchitecture's boundary table, with ``short_len``,
       ``short_train``, the sequence number and, for an admitted burst, the
       slot
     - ``a_train_valid``, ``a_train``, ``a_train_slot``, ``a_train_owed``,
       ``a_train_before_next``

The same checker is bound into bcr_eq_ingress in every build of the ingress
unit testbench, where it runs at the production delay and at each build's
parameters in both simulators.

.. list-table::
   :header-rows: 1

   * - task
     - mode
     - depth
     - engine
     - set
     - seconds
   * - lanes8_ci
     - bmc
     - 18
     - abc bmc3
     - ``make formal``
     - 91
   * - cover8
     - cover
     - 16
     - smtbmc yices
     - ``make formal``
     - 8
   * - lanes8
     - bmc
     - 24
     - abc bmc3
     - ``make formal-full``
     - 180

The lanes8_ci and cover8 times were measured by ``formal/run.sh ci`` with
``FORMAL_JOBS=1``, and the lanes8 time by running that task alone. Every task
passed. The cover task reaches a full training report with and without
``short_len``, a report cut short, a truncated line beat, the second burst's
first beat on the line and a burst that is not admitted.

Four copies of bcr_eq_ingress, each with one deliberate test bug, failed the
bounded check within 16 or 18 cycles: a report on every training beat, the
running sequence number on the line, a start spacing of 2, and line data
taken from the input register. A copy of the checker with the training
report expected one cycle early failed the ingress unit test ``directed`` in
both simulators.

The proof does not cover:

* Sequences longer than the bound. Cycle 0 is in reset, so a beat checked at
  the delay-line output entered the port by cycle 11 in lanes8_ci and by
  cycle 17 in lanes8, which is room for one full training of 8 beats and a
  few short bursts. The sequence-number wrap and the production delay are
  checked only in simulation.
* The training store's contents, its reads and the reference snapshots, the
  events and ``o_now``.
* Other lane counts, NTAPS values and training lengths.

Proofs
------

.. list-table::
   :header-rows: 1

   * - property
     - assertions
     - task
     - kind
     - result
   * - a set leaves in cycle c + EQ_DELAY_BEATS - SET_LEAD of every burst
       and in no other cycle, SET_LEAD cycles ahead of the burst's first beat
       on the delay line
     - ``a_set_due``
     - eq_tags bmc_ci, bmc, short16
     - bounded, 20, 26 and 26
     - pass, sets leave from cycle 25 in short16 only
   * - the record carries the due burst's sequence number and source, so no
       burst is skipped or repeated
     - ``a_set_seq``
     - eq_tags bmc_ci, bmc, short16
     - bounded, 20, 26 and 26
     - pass, sets in short16 only
   * - a set of kind new is the set solved for that burst, with its step and
       quality, kind and reason follow the fallback rule, and a burst without
       a finished job has step and quality zero
     - ``a_set_taps``, ``a_set_kind``, ``a_set_reason``, ``a_set_step``
     - eq_tags bmc_ci, bmc, short16
     - bounded, 20, 26 and 26
     - pass, sets in short16 only
   * - a job starts only for a waiting admitted burst with its whole training
       and no job of its own yet
     - ``a_job_burst``
     - eq_tags bmc_ci, bmc, short16
     - bounded, 20, 26 and 26
     - pass
   * - a solved set belongs to a running job and is never replaced before its
       burst's set is chosen, and no more bursts are in flight than the
       descriptor queue holds
     - ``a_result_job``, ``a_result_kept``, ``a_flight``
     - eq_tags bmc_ci, bmc, short16
     - bounded, 20, 26 and 26
     - pass
   * - every add of the R and P correlation sums, of E_t, of the four lag
       sums and of C(0) gives the exact sum, so none wraps
     - ``a_acc_exact``
     - eq_headroom corr, energy, lag, c0
     - induction, unbounded
     - pass
   * - each of those sums is at most n times its beat bound after n beats,
       with n no larger than the beats of one sum, and the register holds it
     - ``a_acc_bound``
     - eq_headroom corr, energy, lag, c0
     - induction, unbounded
     - pass
   * - a lag term of bcr_eq_foe_term is at most 2^21 in magnitude, the lag
       sums' beat bound divided by LANES
     - ``a_term_re``, ``a_term_im``
     - eq_headroom term
     - bounded, 4, which reaches every output of the two-register unit
     - pass
   * - every beat of a burst, the training included, reaches the lanes with
       the set that arrived SET_LEAD cycles ahead of the burst's first beat,
       so a new set never reaches the burst before and the bank in use is
       never written
     - ``a_taps_of_burst``
     - eq_fir banks4, banks4_pdr
     - bounded, 24, and PDR, unbounded
     - pass
   * - the window of every beat is zero before the burst's first symbol,
       after its last symbol and in the lanes past a partial last beat's
       count
     - ``a_window``
     - eq_fir banks4, banks4_pdr
     - bounded, 24, and PDR, unbounded
     - pass
   * - the lane count at the lanes' output mask is that of the beat, and the
       output lanes past it are zero
     - ``a_lane_count``, ``a_out_lanes_zero``
     - eq_fir banks4, banks4_pdr, zero4
     - ``a_lane_count`` bounded, 24, and PDR, unbounded, ``a_out_lanes_zero``
       bounded, 10
     - pass
   * - every output beat carries its own burst's start, source, last flag and
       lane count, and the first one the record sent with the burst's set
     - ``a_out_side``, ``a_out_rec``
     - eq_fir banks4, banks4_pdr
     - bounded, 24, and PDR, unbounded
     - pass
   * - the oldest waiting job starts, with its slot, sequence number and
       settings, in the first cycle x in which the engine is idle and
       (x - c) + ACQ <= EQ_DELAY_LIMIT, and in no other cycle
     - ``a_job_start``, ``a_job_deadline``
     - eq_sched sched64_ci, sched64, wrap64, short16
     - bounded, 24, 32, 24 and 20
     - pass, a job starts at the end of another in short16 only
   * - jobs start in burst order
     - ``a_job_order``
     - eq_sched sched64_ci, sched64, wrap64, short16
     - bounded, 24, 32, 24 and 20
     - pass, a second job in short16 only
   * - a waiting job is dropped in the first cycle in which the rule fails,
       nothing starts in the cycle the oldest job is dropped, and a slot is
       free two cycles after a drop and one cycle after a job's end or a cut
       training's report, so a burst whose first beat comes one cycle after
       the drop or in cycle x + ACQ can take it
     - ``a_slot_free``, ``a_no_start_on_drop``
     - eq_sched sched64_ci, sched64, wrap64, short16
     - bounded, 24, 32, 24 and 20
     - pass, the first drop needs about 25 cycles in the 64-lane tasks and
       10 in short16
   * - one job at most waits for the engine, because a running job keeps its
       slot until it ends, so two jobs never wait at once
     - ``a_one_waiting``
     - eq_sched sched64_ci, sched64, wrap64, short16
     - bounded, 24, 32, 24 and 20
     - pass
   * - a job ends, with its set decided, in cycle x + ACQ, no later than
       c + EQ_DELAY_LIMIT, when the table pops its burst's descriptor
     - ``a_decided_in_time``
     - eq_sched sched64_ci, sched64, wrap64, short16
     - bounded, 24, 32, 24 and 20
     - pass, jobs end from cycle 17 in short16 only

Tag alignment
^^^^^^^^^^^^^

``formal/eq_tags/eq_tags.sby`` checks bcr_eq_solve at 32 lanes, NTAPS 1,
T_MAX 128 and M_MAX 2, so that T takes the values 64 and 128 and a younger
job can overtake an older one. The scheduler and the table are the RTL.
The elimination and the taps are stand-ins that answer after a free number
of cycles within GJ_LAT and W_LAT - 1, the taps with a free set, fit and
quality. The tap table reads a free value, so a stored set's contents are not
checked. The environment sends descriptors and training reports as
bcr_eq_ingress does (proved in the ingress proof): sequence numbers from zero
after reset, starts 3 cycles apart or more, the admission from the free slots
of the cycle before, one report per burst TB cycles after its descriptor or
earlier when cut, and w, R and P once per job within the bounds of the job
length. Resets may come in any cycle and every other input is free.

The checker ``bcr_eq_tags_sva`` keeps its own record of every burst in
flight, indexed by sequence number, and of up to four solved sets, and
compares each set, record and job with the specification's rules. The unit's
own assertions use implications, which the proof reader does not take, so
they are left out of the proof.

The bounds of bmc_ci and bmc are far too short for the set properties. At
their sizes the first set is due 98 cycles after reset, and the check took
28 s at depth 20, 121 s at depth 26, and grew about 1.4 times with each
further cycle. Within those bounds the proof covers descriptors, reports, the
first jobs and the absence of early sets.

The tasks short16 and cover16 reach the sets. They check bcr_eq_solve at 16
lanes, NTAPS 3, T_MAX 64 and M_MAX 2 with a copy of ``bcr_eq_pkg`` in which
the latencies of the arithmetic and the delay margin are cut. The copy is
written by ``formal/eq_short/short_pkg.py`` when the task runs.

.. list-table::
   :header-rows: 1

   * - constant
     - ``bcr_eq_pkg``
     - short copy
   * - CORR_PAR
     - 16
     - 64, so R_SWEEPS and P_SWEEPS are 1
   * - R_LAT, P_LAT, FOE_LAT
     - 6, 6, 20
     - 1, 1, 1
   * - GJ_LAT
     - GJ_INIT + DIM PIVOT_CYCLES + GJ_BACK
     - 2
   * - W_LAT
     - 36
     - 3
   * - EQ_DELAY_MARGIN
     - 16
     - 0

ACQ is then 13 cycles, EQ_DELAY_BEATS 25 and EQ_DELAY_LIMIT 21, so a burst's
set leaves 23 cycles after its first beat. The stand-ins answer within the
cut GJ_LAT and W_LAT - 1, and the environment sends w, R and P within the
bounds of the cut job length. The scheduler, the table and bcr_eq_solve are
the RTL, and every other constant is that of the build. Only the top 3 bits
of a solved set and of a table read are free, the same bits in every tap
(``EQ_FREE_TOP_W``), which keeps the search short. A set moves as one word,
so a set of another burst still shows in those bits.

.. list-table::
   :header-rows: 1

   * - task
     - mode
     - depth
     - engine
     - set
     - seconds
   * - bmc_ci
     - bmc
     - 20
     - abc bmc3
     - ``make formal``
     - 28
   * - bmc
     - bmc
     - 26
     - abc bmc3
     - ``make formal-full``
     - 121
   * - short16
     - bmc
     - 26
     - abc bmc3
     - ``make formal-full``
     - 261
   * - cover16
     - cover
     - 26
     - smtbmc yices
     - ``make formal-full``
     - 86

The times of bmc_ci and bmc were measured by running sby on the task alone,
those of short16 and cover16 while other work loaded the machine. bmc_ci took
167 s and bmc 518 s when run again on that machine with the free values driven
as below, both passing.
cover16 reaches a set leaving, a set of kind new and a
set with reason busy, each in cycle 25. It runs with ``cover_assert``, so
every assertion is also checked along the traces that reach the covers.
short16 checks every assertion on every trace up to cycle 25, which holds the
set of the first burst only, since first beats are 3 cycles apart or more.
Each further cycle took about 1.4 times as long as the one before.

The stand-ins' free values are undriven wires. The script drives them with
free values before ``prep``, because ``prep`` otherwise takes each one as
undefined and every reader then sees a value of its own. Before that change
cover16 showed a false failure of ``a_set_kind`` on a set of kind new, whose
fit differed between the table and the checker. No set leaves within the
bounds of bmc_ci and bmc, so their results did not depend on it.

The set properties are also checked in simulation: the checker is bound into
bcr_eq_solve in the solve unit testbench and its m4 build, and all 18 tests
passed with it in both simulators, which covers busy drops, cut and short
trainings, resets and the table commands of those tests.

A copy of bcr_eq_sched that makes a cut burst eligible failed
``a_job_burst`` at depth 6. A copy of bcr_eq_table that keeps the previous
source in the record of a burst without a finished job failed ``a_set_seq``
in the solve test mixed_1 in both simulators. Three copies of bcr_eq_table,
each with one deliberate test bug, were run in short16. A set that leaves one
cycle late failed ``a_set_due`` and a short burst given a new set failed
``a_set_kind``, both at cycle 25. A buffer that takes any solved set for the
head burst passed, because within the bound the buffer never holds the set
of another burst. In the solve test mixed_1 it failed the table's own
``a_no_seq_err`` and the testbench's compare in the team simulator.

Accumulator headroom
^^^^^^^^^^^^^^^^^^^^

Every accumulator of bcr_eq_cov (R and P in each of 16 slots, E_t) and of
bcr_eq_foe (the real and imaginary sums of both lags, C(0)) is a
``bcr_xcorr_acc`` fed by the two carry-save rows of one beat.
``formal/eq_headroom/eq_headroom.sby`` proves it by k-induction (depth 5) at
the production widths of ``bcr_eq_pkg`` for T_MAX 512 and 64 lanes. The
checker ``bcr_eq_acc_sva`` keeps the exact sum and the number of beats n
since the clear. The proof assumes that each beat's sum is within its full
scale bound and that a sum takes at most its number of beats.

.. list-table::
   :header-rows: 1

   * - task
     - width
     - bound of one beat
     - beats
     - largest sum
   * - corr
     - R_W = P_W = 30
     - LANES 2^18
     - TB_MAX
     - 2^27
   * - energy
     - ET_W = 31
     - 2 LANES 2^18
     - 2 TB_MAX
     - 2^29
   * - lag
     - FOE_ACC_W = 33
     - LANES 2^21
     - TB_MAX
     - 2^30
   * - c0 (unsigned)
     - FOE_C0_W = 31
     - LANES 2^21
     - TB_MAX
     - 2^30

A product of two symbols is at most 2^18 in magnitude and a C(0) term is twice
four squares. A lag term is four products of a symbol by conj(delta) times a
symbol, whose parts are at most twice a symbol because the magnitudes of the
real and imaginary parts of delta add up to 2 at most. The task term proves
that bound on bcr_eq_foe_term with every input free. Energy is checked as a
signed sum. One bit less would not hold the largest sum of E_t or C(0), and
two bits less would not hold that of R, P or the lag sums. Each task took 1 to
2 s when run with sby alone.

The two assumptions are assertions in simulation. The checker is bound into
every bcr_eq_cov_dot of the cov unit testbench and to the five accumulators
of bcr_eq_foe in the foe unit testbench, in every build, and all 55 tests
passed in Verilator and in the other simulator. That the carry-save rows of
a beat hold the exact sum of its products is not proved. The k-induction ran
for more than 5 minutes without an answer when the Booth products were part
of the proof, so it rests on the existing check in bcr_eq_cov_dot and on the
unit tests.

Copies of ``bcr_eq_pkg`` with R_W and P_W 3 bits narrower, ET_W 2 bits
narrower, FOE_ACC_W 2 bits narrower and FOE_C0_W 1 bit narrower each failed
``a_acc_exact`` in a bounded run of the same check (depth 22), at step 5 for
R and step 9 for the others. A copy of ``bcr_xcorr_acc`` that ignores the
clear failed ``a_acc_exact``, and one that holds the register on an add
failed ``a_acc_bound`` and ``a_acc_exact``, both within the depth of 5. A
copy of bcr_eq_foe_term that scales a weight of 2 by 4 failed ``a_term_im``. In
simulation, a copy of bcr_eq_cov without the clear at later sweeps failed
``a_sum_length`` in both simulators, and a copy of bcr_eq_foe without the
clear of the lag sums after the first pass failed ``a_acc_exact`` in both
simulators.

Tap banks
^^^^^^^^^

``formal/eq_fir/eq_fir.sby`` checks bcr_eq_fir at 4 lanes and NTAPS 3. The
environment sends the delay line's stream: bursts without idle cycles inside,
first beats 3 cycles apart or more, and one set per burst exactly SET_LEAD
cycles ahead of its first beat. Resets may come in any cycle, and a stream
starts anew after one. One-beat bursts, back-to-back bursts, partial and
truncated last beats and idle cycles are all free. Each set has 3 free bits,
placed at the top of every one of its taps, and each input symbol has 3 free
top bits. The bank select and the window move whole words, so a set or a
symbol in the wrong place shows in any bit, and the narrow values keep the
search short. The arithmetic of the lanes is not checked.

The checker ``bcr_eq_fir_sva`` keeps the set that is waiting, the set of the
open burst and its own copy of each beat through the four stages. It
compares the taps and the window that enter the lanes, the count at the
output mask, and the output sideband and record. The unit's own assertions
use implications, which the proof reader does not take, so the sby script
cuts them from a copy of the file before reading it. Only ``a_out_lanes_zero``
looks at the lanes' results, which brings every multiplier into the proof, so
it runs alone in zero4 and the other tasks delete it.

.. list-table::
   :header-rows: 1

   * - task
     - mode
     - depth
     - engine
     - set
     - seconds
   * - banks4
     - bmc
     - 24
     - abc bmc3
     - ``make formal``
     - 50
   * - cover4
     - cover
     - 16
     - smtbmc yices
     - ``make formal``
     - 4
   * - banks4_pdr
     - prove
     - unbounded
     - abc pdr
     - ``make formal-full``
     - 318
   * - zero4
     - bmc
     - 10
     - abc bmc3
     - ``make formal-full``
     - 76

The times were measured by running sby on each task alone while one other
proof ran. The cover task reaches a one-beat burst, a partial last beat of one
lane, and a burst's last beat and the next burst's first beat in adjacent
stages. Cycle 0 is in reset and a first beat comes no earlier than cycle 3,
so the bound of 24 covers a few short bursts. zero4's bound of 10 reaches the
output of a burst's first 3 beats. banks4_pdr proves the properties of banks4
without a bound, for the narrowed taps and symbols.

Nine copies of bcr_eq_fir, each with one deliberate test bug, failed within
the bound: the new bank taken one burst late and the set written into the
bank in use (``a_taps_of_burst``), the previous beat's tail kept across a
burst boundary, the next burst's head taken into a last beat's window and a
truncated last beat cut to its lane field (``a_window``), the record taken
from the bank in use (``a_out_rec``), the truncation ignored at the mask
(``a_lane_count``), the lane field of a partial last beat sent unchecked
(``a_out_side``), and every lane kept (``a_out_lanes_zero``, in zero4 at
depth 9).

The checker is bound into bcr_eq_fir in every build of the filter unit
testbench, and all 13 tests passed with it in Verilator and in the other
simulator. The copy that takes the new bank one burst late failed
``a_taps_of_burst`` in both simulators before the testbench's own compare.

The proof does not cover the lanes' sums, more than one tap copy (COPIES is 1
below 17 lanes), other lane counts and NTAPS values, and streams longer than
the bound.

Acquisition deadline
^^^^^^^^^^^^^^^^^^^^

``formal/eq_sched/eq_sched.sby`` checks bcr_eq_sched at 64 lanes, NTAPS 3,
T_MAX 128 and M_MAX 4. T then takes the values 64 and 128, with ACQ of 95 and
98 cycles, EQ_DELAY_LIMIT is 120 and the time base has 9 bits. The
environment sends descriptors and training reports as bcr_eq_ingress does
(proved in the ingress proof): a time base that counts from a fixed value,
descriptors two cycles after the first beat and 3 cycles apart or more,
sequence numbers from zero after reset, the admission into the lower slot
that was free in the cycle before, legal T and M, and one training report
per burst after its descriptor and no later than the next one, cut short or
not. A report may come earlier than a real training allows. Resets may come
in any cycle. wrap64 starts the time base at 500, so that it wraps at cycle
12.

The checker ``bcr_eq_sched_sva`` keeps each slot's burst, with its first-beat
cycle c and its job length from ``acq_cycles``, and the engine's end cycle. It
applies the rules of the interface specification (Admission, jobs and busy)
to decide the start, the drops and the free slots in every cycle and compares
them with the unit's outputs. The unit's own assertions are cut from a copy
as in the filter proof.

.. list-table::
   :header-rows: 1

   * - task
     - mode
     - depth
     - engine
     - set
     - seconds
   * - sched64_ci
     - bmc
     - 24
     - abc bmc3
     - ``make formal``
     - 83
   * - cover64
     - cover
     - 32
     - smtbmc yices
     - ``make formal``
     - 20
   * - sched64
     - bmc
     - 32
     - abc bmc3
     - ``make formal-full``
     - 299
   * - wrap64
     - bmc
     - 24
     - abc bmc3
     - ``make formal-full``
     - 77
   * - short16
     - bmc
     - 20
     - abc bmc3
     - ``make formal-full``
     - 263
   * - cover16
     - cover
     - 20
     - smtbmc yices
     - ``make formal-full``
     - 34

The times were measured by running sby on each task alone while one other
proof ran, those of short16 and cover16 on a machine loaded with other work.
When run again on that machine with ``a_one_waiting``, sched64_ci took 479 s,
cover64 157 s, wrap64 688 s and sched64 1,131 s, all passing, and a run of
sched64_ci without it was no faster up to cycle 17. cover16 took 76 s in a second
run, so it is left out of ``make formal``. The covers of a job's end are
built in cover16 only (``COVER_END``), because no job ends within cover64's
bound. The search grows by about 1.15 times with each cycle. A PDR run of
an earlier set-up (16 lanes, a free start of the time base) gave no answer in
12 minutes, so the proof is bounded. The cover task reaches a job that runs
while another waits (cycle 7), a drop (cycle 24) and a burst admitted into
the dropped slot with its first beat one cycle after the drop (cycle 29), so
sched64_ci stops one cycle short of the first drop.

The 64-lane bounds are too short for a job to end, because ACQ is at least
95 cycles, so those tasks check ``a_decided_in_time`` only in that no job ends
early. Within sched64's bound a job can be dropped and its slot taken again,
with T of 64 and 128.

The tasks short16 and cover16 reach the end of a job. They check
bcr_eq_sched at 16 lanes, NTAPS 3, T_MAX 64 and M_MAX 4 with the short copy
of ``bcr_eq_pkg`` described under Tag alignment. ACQ is then 13 cycles for M
up to 2 and 19 for M of 3 and 4, EQ_DELAY_LIMIT is 27, and the time base has
7 bits and does not wrap within the bound. The unit itself is the RTL, with
its job length table built from the short constants. cover16 reaches a job
that runs while another waits (cycle 7), a drop (cycle 10), a burst admitted
into the dropped slot (cycle 15), the end of a job (cycle 17) and the end of
a job with the waiting job starting in the same cycle (cycle 17). It runs
with ``cover_assert``, so the assertions are also checked along those traces.
short16 checks every assertion on every trace up to cycle 19, so the end of
the first job, the start of the next one at that end and their order are
checked against the rules. A PDR run of short16's properties (with a delay
margin of 2) gave no answer in 12 minutes and was stopped, so the proof is
bounded.

Two jobs never wait at once. A running job keeps its slot until it ends, and
a burst's training report comes before the next descriptor, so in the cycle
the engine frees the one waiting job starts or is dropped. ``a_one_waiting``
checks this on the unit's own slot flags (``pending_r`` and ``eligible_r``,
connected by the bind). A cover of both slots waiting was not reached within
29 cycles in a cover run with a delay margin of 2, and the unit's choice of
the older of two waiting jobs (``older_r``) is never exercised.

Four copies of bcr_eq_sched, each with one deliberate test bug, failed: the
deadline one cycle late (``a_job_deadline`` at depth 24), the deadline one
cycle early and the oldest slot taken whether it waits or not
(``a_job_start`` at depth 24), and a dropped slot never freed
(``a_slot_free`` at depth 32). A copy whose jobs take ACQ + 1 cycles passed
the 64-lane tasks, as no job ends within them, and failed ``a_decided_in_time`` at cycle 17 in
short16. A copy that keeps a started job's slot pending failed
``a_one_waiting`` in short16 at cycle 7, and in the solve test mixed_1 in the
team simulator.

The checker is bound into bcr_eq_sched in every build of the solve unit
testbench, and all 18 tests passed with it in Verilator and in the other
simulator. The copy whose jobs take ACQ + 1 cycles failed
``a_decided_in_time`` in the solve test deadline_1 in both simulators. A
second job starts no earlier than ACQ cycles after the first, so
``a_job_order`` cannot fail within the bound. A copy that sends the other
slot's sequence number with a job failed it in the solve test mixed_1 in both
simulators. Because a running job keeps its slot until it ends, and a burst's
training report comes before the next descriptor, two jobs never wait at
once, so the choice of the older one is not exercised.

Chain
-----

The chain testbench (``dv/chain``) connects bcr_eq_top to bcr_top as in the
receiver. The equalizer's output stream drives Bursa-CR's input ports
directly, both blocks share one clock and one reset, and each block has its
own APB requester and the port checker of its own top-level testbench. Both
blocks are built at 16 lanes (``rtl/bcr_l16.f`` with the equalizer's files),
because the production build of the two together had not finished compiling
after 15 minutes on a machine loaded with other jobs. The 16-lane build takes about
6 minutes.

The generator ``chaingen.py`` sends six bursts from six sources through the
equalizer model's channel generator, each with its own Jones matrix, DGD,
residual dispersion, receiver I/Q skew and imbalance, an offset drawn in its
own sixth of +-3 GHz, 100 kHz linewidth and 12 dB SNR per symbol. A burst
holds the training (T = 512), then Bursa-CR's 64-symbol sync word on both
polarizations at S = 8, directly behind the training, then 384 to 1,023
random QPSK symbols. First beats are far enough apart that both blocks find
their engines idle, so every burst is solved and estimated.

.. list-table::
   :header-rows: 1

   * - block
     - set-up before the first burst
   * - Bursa-EQ
     - TRAIN (T = 512, M = 16), AMP 128, LAMBDA 4096, THR 0x8000, BANK 0 and
       training bank 0
   * - Bursa-CR
     - EST_CFG (N = 512, M = 16), QUAL_THR 0x0F5C, CPE_CFG (L = 8),
       SYNC_WORD0 to SYNC_WORD3, SYNC_CFG (S = 8, threshold 0x80)

Both ports also read ID and a setting back before the traffic, and every
counter and STATUS after it. Bursa-CR's port also reads TBL_VALID and the
source table entries of the six sources.

The equalizer's cycle model gives its output beats and records. Those beats,
cycle for cycle, are the input of Bursa-CR's model, which gives Bursa-CR's
output beats and records. The testbench compares every equalizer beat and
record at its exact cycle, every Bursa-CR beat (``tdata``, ``tuser`` with the
record, ``tlast``) in order, and every APB response on both ports. Bursa-CR's
beats are compared in order because its specification bounds their timing
without fixing it, and the first beat of each burst is checked against that
bound (Bursa-CR interface specification, Latency).

The testbench also scores Bursa-CR's output against the channel. The
estimate error is the record's ``est`` against the channel's true offset. A
symbol error is a symbol after the sync word whose I or Q sign differs from
the sent symbol, where a zero counts as positive. Neither figure has a pass
rule, because the accuracy targets of both blocks are set over 200 bursts per
point against double-precision models, which this test does not run. The
generator prints the same figures from the models. The figures below were
measured by ``make test TESTS=chain`` with seed 1, and both simulators give
them.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - estimate error, RMS over 6 bursts
     - 0.872 MHz
   * - largest estimate error of one burst
     - 1.381 MHz
   * - symbol errors after the sync word
     - 3 of 7,572

The chain test holds ``i_m_tready`` high and writes neither IRQ_EN, so
Bursa-CR's backpressure and both interrupts are left to the blocks' own
tests. The equalizer's job starts are internal and are not compared here.

Gate level
----------

``make gate-eq`` synthesizes the equalizer with the settings of ``make
synth-eq``, renames the netlist's modules as ``make gate`` does, and runs the
top-level test smoke on the netlist in the team simulator from unknown state
with ``+x_checks``. Its settings are in ``dv/gate/gate.mk``. The top-level
testbench holds the netlist through ``tb_gate_eq_dut``, which delays every
output by a tenth of a clock phase so that the testbench reads the values
from before the edge, as Bursa-CR's gate-level run does. The job starts that
the testbench compares are taken at the job port of bcr_eq_solve, which is
kept as a unit in the netlist. From the cycle after the first reset, o_m_tvalid,
o_m_tlast, o_m_tuser, o_rec_valid, o_pready, o_pslverr, o_irq and the job
start must be known in every cycle. The target passes only when the test
passes and that check counted cycles and found no unknown value.

The production netlist was not simulated, because its synthesis did not fit
in memory. Synthesis ran with three threads under an address-space limit of
10 GB (``prlimit --as``), which the machine's shared memory requires, and
each run of ``make gate-eq`` stopped with out of memory:

.. list-table::
   :header-rows: 1

   * - build
     - stopped after (min)
     - peak resident (GB)
   * - production
     - 26.0
     - 7.4
   * - 16 lanes (``GATE_EQ_DEFINES=BCR_LANES=16``)
     - 14.9
     - 7.2
   * - 16 lanes, with glibc's ``MALLOC_ARENA_MAX=2``
     - 15.7
     - 6.9

The address space ran 2 to 3 GB above the resident memory, and an earlier
run of ``make synth-eq`` without a limit peaked at 9.0 GB resident. The
16-lane build keeps the elimination and the taps of NTAPS 7, about half of
the production cells, so it needs nearly as much.

A fourth run took a smaller build, 16 lanes and NTAPS 3
(``GATE_EQ_DEFINES="BCR_LANES=16 BCR_EQ_NTAPS=3"``), with the smoke vectors
of those sizes written by ``eqgen.py --case smoke --seed 1 --lanes 16 --ntaps
3 --t-max 512 --m-max 16`` from a test list in the build folder, since no
test folder holds that build. It passed. Synthesis took 32.7 minutes and gave
1,424,680 cells, the simulation took 212 s, and the target peaked at 2.9 GB
resident, all on a machine loaded with other work. The test compared 225
beats, 4 records, 4 job starts and 74 APB accesses with the model, and the
control outputs were known in all 2,098 cycles after reset.

A copy of ``tb_gate_eq_dut`` that makes o_irq unknown while it is low, run
on the RTL of the 16-lane build with bcr_eq_top renamed to the netlist's
name, failed the check in the first cycle after reset and the simulator
exited with 1. The unchanged module on the same RTL passed smoke with 2,610
cycles known.

What is not checked
-------------------

* The proofs hold within the limits listed with each of them under Proofs.
  The sets of the tag alignment and the end of a job are reached only in
  the 16-lane tasks with the short constants, within bounds that hold the
  first set and the first job ends. At the other sizes those properties are
  checked in simulation. Two jobs never wait at once, so the unit's choice
  between them is never made.
* The chain of the two blocks runs at 16 lanes, with six trained bursts and
  one seed. The production build of the chain was not run.
* The model lists no ``o_irq`` cycles, so the interrupt is checked at STATUS
  reads and while IRQ_EN is zero, not cycle by cycle. Reads of a counter or of
  STATUS within 8 cycles of an event that changes it are not compared,
  because the specification does not fix the cycle in which the register
  shows the event.
* A write with PSTRB other than ``4'hf`` is checked by the register unit
  testbench only, because the model's APB accesses carry no strobe.
* The unit-level rules of the ingress testbench other than the framing are
  taken from the microarchitecture's boundary table, which the unit's own
  designer applied.
* The solve testbench checks a table command's acknowledge within 6 cycles
  and its events within two cycles of the set, not at one cycle.
