Verification
============

Bursa-CR is verified by simulation of every unit and of the top level, by
line and branch coverage of the RTL over those simulations, by bounded and
unbounded proofs of the units where a proof reaches what simulation misses,
and by planted faults that measure the testbenches. CI runs all of them with
``make -k ci`` from the repository root, and every step reports before the run
fails.

CI targets
----------

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - target
     - runs
     - fails when
   * - ``make lint``
     - both linters on every build (prod, l16, n256, m4, m64)
     - any warning
   * - ``make header``
     - compiles a probe of ``include/bcr_regs.h`` and compares every register
       address, field, reset value, record field and fallback reason with the
       tables of the interface specification
     - any difference, a macro that the specification does not name, or a
       header that does not compile
   * - ``make model``
     - checks the bit-accurate model against the float model and the
       specification's tables (``dv/model/selfcheck.py``), and regenerates the
       sine table package and compares it with the committed one
     - any failed check, or a package that differs from its generator's output
   * - ``make test``
     - every test of every ``tests.txt`` under ``dv/`` in the team simulator,
       and in Verilator those of the production build of each unit and top
       level, with the Verilator builds carrying line, branch and user
       coverage; the Verilator runs of the other builds and of the chain
       (``VERILATOR_LATER`` in ``tools/flow.mk``) are left to ``make
       test-verilator``
     - a test fails that is not a listed known issue
   * - ``make elab``
     - the elaboration check of the production build
     - any error
   * - ``make coverage``
     - merges the coverage data that ``make test`` left and reports it for
       ``rtl/*.sv`` and for the cover points of the top-level testbench
     - lines or branches under 90%, a cover point neither hit nor waived, or
       a waiver that is malformed, unused or hit
   * - ``make formal``
     - the CI set of proofs, as many at a time as the process may use cores
     - any result other than PASS, including a time-out (1800 s a task)
   * - ``make mutants``
     - the rows of the mutant table, in the team simulator
     - a row of a joined unit whose result is not the expected one

``make formal-full`` runs the longer proofs described under Formal proofs and
is not part of CI. Neither are ``make test-long``, which runs the tests of the
``long.txt`` files beside the ``tests.txt`` files in both simulators (the
200-burst accuracy tests of both blocks, ``top/accuracy`` and
``eq/top/acc_*``, for which CI runs ``top/accuracy_short`` and
``eq/top/acc_short`` with 50 bursts a point instead, every test but the first
of each non-production build, and ``top/soak`` and ``top/result_pile``), and ``make test-verilator``, which runs the
Verilator runs that ``make test`` leaves out. The README (Using it) lists
what CI leaves to these targets and why.

Registers
---------

The register map is checked twice. ``top/apb_regs`` reads every register after
reset, ID included, and compares each full 32-bit value with the reference
model, whose reset values and ID (block code, major and minor version) are its
own parameters. The same test writes legal, illegal and partial-strobe values
and reads them back, and other top-level tests cover the source table, the
staged sync word, the counters and the interrupt. ``make header`` reads the
register table, the counter table and the output sideband table of the
interface specification, and checks them against the C header and against the
reset values and the output sideband layout of the reference model. A copy of
the RTL with its ID set to version 0.1 failed ``top/apb_regs`` on both ID
reads in the team simulator, and copies of the header with one address, shift,
reset value or record field changed, one macro removed or one added each
failed ``make header``.

``unit/regs`` drives bcr_regs alone, with a source table that acknowledges a
request a cycle after it at the earliest, as bcr_solve does, and after up to
three busy cycles more. Each round writes and reads back a read-write
register, reads ID, writes and reads back a source table entry, or writes the
table with partial strobes and then CTRL. About half of the rounds hold their
first access across a reset of three cycles, entered from the setup phase or
from an access cycle, or set it up in the last cycle of a reset. A register
access must complete in its first access cycle with ``i_rst_n`` high, a table
access must wait at least one cycle and a refused table write none, and the
values read back are compared with the testbench's own copy of the
registers, which a reset returns to the values of the interface
specification. ``o_tbl_clear`` may rise out of reset only with a completed
write of CTRL bit 1. The top-level port checks hold every access of the
top-level tests to the same wait states. A copy of the RTL whose request
registers were reset failed both ``unit/regs`` tests in the team simulator,
with accesses that waited a cycle after a reset, and the RTL of release 1.0,
whose response follows the APB inputs in the access phase, passed them.

Estimator testbench
-------------------

``dv/unit/estimator`` runs bcr_pow4, bcr_xcorr and bcr_solve together, wired
as in the block. The testbench takes the place of bcr_ingress and of the NCO's
pop. It admits a burst at its first beat when ``o_slot_free`` shows a free
slot, sends the window beats to the tap two cycles later, sends the descriptor
with the last window beat, and pops each result once the burst's first beat
would leave the delay line. The pre command, ``vectors.py``, places the bursts
in a scenario at the input port and takes every expected value from the
reference model, so the testbench holds no arithmetic of its own.

.. list-table::
   :header-rows: 1

   * - observed at
     - checked against the model
   * - lag pairs (bcr_xcorr to bcr_solve)
     - C(1) to C(M) and C(0) of every pass, passes in order, only for
       estimated bursts
   * - jobs and job ends
     - M, one job for each estimated burst and none for a busy one, at most
       two jobs in the solver, the end status (done, busy or short) of every
       admitted burst in burst order
   * - result pushes
     - sequence numbers in burst order, the push no later than DELAY_BEATS
       cycles after the burst's first beat, at most 80 cycles after the
       window's last beat for a job that started on arrival at N = 512 and
       M = 16 (production build), and the event outputs
   * - popped results
     - estimate, quality, applied step, fallback, reason and ``no_stored``
   * - source table
     - the valid bit of each entry written by a reliable estimate, then every
       valid bit and every entry read back through the table port at the end
   * - admission
     - the admission of every burst

The tests cover every legal N with every M, offsets within 3% of baud/8 on
both sides, bursts and windows shorter than N, under 256 symbols, of 2M
symbols or fewer and truncated ones, all-zero, noise and clipped windows with
thresholds from 0 to 0xFFFF, fallbacks to stored estimates and to zero,
bursts at the sustained rate, waiting and dropped jobs, jobs at the edge of
their deadline, refused one-beat bursts, and a random start state. The
longest test holds 300 bursts, so the sequence number wraps. The m4, n256,
l16 and m64 builds run a subset against vectors made for their parameters.

The angles and unwrapped phases of bcr_solve have no port and no signal named
in the microarchitecture, so they are checked only through the estimate and
the quality. The lag sum past M in the last pass of an odd M is not checked,
because the specification does not define it. The model leaves open any
admission or busy decision that lies within 8 cycles of its boundary. In most
tests the generator moves such a burst later in steps of 5 cycles until none
is left, and the m4 tests hold no dropped job. The boundary tests instead
sweep a waiting job across its deadline one cycle at a time and give each
waiting burst a source of its own. For an open decision the testbench takes
the outcome that the design shows first (a job start, or the job end) and
then expects the model's result for that outcome, so a job started at the last
cycle the design allows must still push its result by the deadline.

The reuse test sweeps a one-beat burst across the cycle in which a job of
N_MIN and M_MAX frees its slot, so that one of the bursts takes the slot while
the job's last lag pairs are still in the correlator. It runs with
``+tap_lat=1``, which taps the first beat a cycle after admission as the
ingress does, one cycle sooner than the other tests.

The top-level test ``deadline_edge`` leaves no decision open. Its model takes
the deadline rule and every other timing of the schedule as exact. Each
waiting job waits behind a job of N_MAX and
M_MAX that started on arrival, and its first beat is moved from 2 cycles
inside its deadline to 2 cycles outside in steps of one cycle. The waiting
windows are 256, 512 and N_MAX symbols where the build allows them, each with
the largest M that still lets the job wait for the correlator. A limit one
cycle off in either direction changes the outcome of one burst of each sweep,
which the record comparison reports. The m4 build has no such test, because
none of its waiting jobs can reach the edge while it waits for the correlator.

The top-level test ``extremes`` drives the saturating roundings. Its symbols
take every combination of -512 and 511 on the four components of X and Y,
every combination of -512, 0 and 511 with a zero in it, and pairs 22.5 degrees
off an axis, where the imaginary part of the second squaring is largest. The
first and the last lane take every combination in turn, and the other lanes
take them at random. Six bursts (two in the l16 build) hold them in windows of
N_MAX, which fall back to a zero step, so the NCO passes them unchanged to the
carrier phase stage. Three bursts start with a clean window of N_MAX at
15 dB, so that the combinations after it are derotated at every phase. Every
output beat and record is compared with the model, as in every top-level
test.

Top-level stress tests
----------------------

At the top level the model takes every timing of the estimator schedule that
the interface specification gives as exact. These are the admission of a
burst to a free slot, the release of a slot, the solver contexts, the order in
which ends are taken, the drop of a waiting job and what it frees, the cycle of
every result push in burst order and the limit of 8 open jobs. One exact
timing is not taken: the cycle from which the job behind a waiting job that
starts is the oldest waiting job, which the specification puts at the cycle
after the check that starts the job ahead. That cycle decides a drop only when
the job's deadline passes before the job ahead starts. The model takes it as
the start of the job ahead and runs the schedule again with it one cycle
earlier, as specified, and one cycle later. A burst whose outcome changes is
moved later, so that timing is not driven at the ports. A scenario can ask
for N, M and the threshold to be captured exactly at the first beat
(``exact_capture``). The model
refuses a scenario in which an estimated result would be in the NCO's queue
later than DELAY_BEATS - 1 cycles after its burst's first beat.

The tests that run ``dv/model/check_pushes.py`` after the simulation compare
the cycle of every result push, as the testbench sees ``res_push``, with the
model's. The testbench sees the pushes a fixed number of cycles after the
input port, which the specification does not give, so the cycles are compared
relative to the first push.

The estimator testbench keeps every timing of the schedule open, because its
ingress stand-in admits and taps on its own timing. Its model runs the schedule
again for every timing offset from -8 to +8 cycles, one timing at a time and
all of them together. Trying only the two bounds is not enough, because a
decision that follows a train of short bursts can flip at an offset in between
and agree again at both bounds.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - test
     - builds
     - stimulus
   * - ``result_pile``
     - prod, m64, l16
     - A job of N_MAX and M_MAX starts on arrival. A waiting job follows, 0,
       1, -1 or -4 cycles from its deadline edge (0 only in the m64 and l16
       builds), with N_MIN or 512 symbols and M_MAX, with 512 symbols and 16
       where M_MAX is larger, or with N_MIN symbols and M of 1 or 3. Bursts of
       1 to 3 beats and windows of N_MIN to 2N go at the highest rate around
       both, so that the results of short and refused bursts queue behind the
       two.
       At N = 512 and M = 16 a burst that finds the estimator idle right after
       the queue carries the 80-cycle latency line in the production build.
       The test ends with one-beat bursts at the highest rate for as long as a
       job of N_MAX and M_MAX takes. In the m64 build ``result_pile_pushes``
       runs the same stimulus and compares every result push with the model.
   * - ``late_result``
     - prod, m64
     - A job of N_MAX and M_MAX starts on arrival, and one-beat bursts follow
       every 3 cycles while it runs, so that their results queue behind its
       result. Bursts of N symbols then come as soon as the job before each
       ends, with one-beat bursts between them, for DELAY_BEATS cycles plus
       twice the long job. They have N_MAX and M_MAX, 512 and N_MIN symbols
       with M_MAX, or N_MIN symbols with M of 4 and 1, and the short jobs are
       soon held back by the limit of 8 open jobs. Further runs put a waiting
       job of N_MIN or 512 symbols and M_MAX at its deadline edge behind the
       long job. Every result push is compared with the model. In seed 1 the
       smallest margin of an estimated result to DELAY_BEATS - 1 is 4 cycles in
       both builds, for a waiting job at its deadline edge, and that of any
       other result is 7 cycles (``make test`` for the production build and
       ``make test-long`` for the m64 build).
   * - ``spec_edges``
     - prod
     - Exact admission, deadline and capture. A burst arrives 1 to 9 cycles
       after the last beat of a short window of 1 to 3 beats while the other
       slot holds a job, -2 to 8 cycles after a waiting job is dropped at its
       deadline, and 3 to 9 cycles after the last beat of a waiting window
       that ends after the job's last start, which drops the job when the
       window is complete.
       EST_CFG writes complete 2 cycles before to 1 cycle after a first beat.
       Offsets of 0.995 to 1.005 times baud/8, both signs, are estimated with
       M of 1, 2, 3 and M_MAX at N of 256 and N_MAX.
   * - ``slot_release``
     - prod, l16
     - Exact release of a slot by an estimated job. A burst arrives in the
       cycle before the slot frees and, in a separate run, in that cycle,
       while a waiting job or a short window holds the other slot, so that
       it falls back busy in the first run and is estimated in the second.
       The jobs are a job on arrival of N = 512 and M = 16, a job of N_MIN
       and M = 16 whose passes are lengthened to 6 cycles, a one-pass job on
       arrival of N_MIN and M = 2, a waiting job of N = 512 and M = 4 and a
       waiting job of N_MIN and M = 1. The l16 build has no pass longer than
       its window, so only the first and the fourth run there. The long job
       ahead of each waiting job has its slot taken again in its own release
       cycle.
   * - ``reset_sweep``
     - prod
     - Every burst starts in the first cycle after a reset, with the settings
       at their reset values and an APB read in the same cycle, and is cut by
       a reset of one cycle. The reset steps by one cycle from DELAY_BEATS - 16
       cycles after the burst's first beat to 16 cycles after the last of its
       11 beats would leave with the first beat at its latency bound, so it
       falls on the cycles in which the estimate and the sync decision are
       taken and every output beat leaves.
       The beats that leave before each reset are compared as a prefix of the
       burst, and one last burst leaves whole.
   * - ``soak``
     - prod, l16
     - Phases of bursts at the highest rate with every legal N, M from 1 to
       M_MAX, thresholds from 0 to 0xFFFF, every last-beat lane count, signal,
       noise, zero and clipped windows, every framing error of the interface
       specification, stalls of 1 to 32 cycles and long enough to overrun the
       buffer, and APB traffic while bursts run (source table writes and reads
       of entries that no burst uses, counter, STATUS and TBL_VALID reads, and
       settings writes). Quiet blocks between phases start once the output of
       every earlier burst has left by the model's bound, and they change the
       output settings, write the source table entries of the bursts, clear
       the valid bits and STATUS. A reset falls in an open burst with output still
       due. The test runs in overrun mode, and counter reads during traffic
       are checked for their response only.
   * - ``contest``, ``contest_seed2``, ``contest_seed3``
     - prod
     - Bursts of 1 to 4 beats between windows of N to N + 2 beats, with
       first beats 3 to 70 cycles apart, at N = 512 and 1024 with M = 16 and
       at N_MIN with M of 1, 2 and 4, so that the slots, the solver contexts
       and the order in which ends are taken are contested. Every timing of
       the schedule is exact. ``contest_seed3`` also compares every result
       push with the model.
   * - ``drop_follow``
     - prod, l16, m64, m4
     - A job of N_MIN symbols and M of 4 starts on arrival, and a window of
       N_MAX with M_MAX arrives while it runs, waits and is dropped once its
       window is complete. A burst of N_MAX follows 0, 1 or 2 cycles after the
       drop. It is dropped in the first run, where it cannot start on
       arrival, and estimated on arrival in the other two. Every result push
       is compared with the model, which in the l16 build also fixes the cycle
       in which the dropped job's end is ready.
   * - ``apb_unaligned``
     - prod
     - Accesses with address bits 1:0 set. ID is read at 0x001, 0x002 and
       0x003, SRC_TABLE0 is written at 0x403 and read at 0x400 and 0x401, and
       EST_CFG, IRQ_EN, entry 127 and TBL_VALID are accessed the same way. An
       unmapped write and read and a write with a partial strobe return
       ``o_pslverr``. A noise burst from source 0 then falls back to the step
       written at 0x403.

The probe burst of ``result_pile`` at N = 512 and M = 16 gets the 80-cycle
latency line in the production build only, where its result is in the queue
79 cycles after its window. In the m64 build the probe starts while the
results of earlier bursts still drain, two in every three cycles, so its
result waits for them (222 cycles after its window in seed 1, in the team
simulator) and only its deadline is checked.

Coverage
--------

The Verilator test binaries are built with ``--coverage-line``, which places a
counter on every procedural block and on every arm of an ``if`` and a
``case``, and with ``--coverage-user``, which counts the bins of the testbench
covergroups. Each test writes ``coverage.dat`` into its own build folder.
``make coverage`` merges every ``coverage.dat`` under
``build/tests/verilator``. For lines and branches it counts only sources under
``rtl/``, so the testbenches and the macro models are left out. A point is
counted once for its place in the source, summed over every instance and
parameter set. A line is covered when a block that spans it was entered, and a
branch when its arm was taken. The report lists each file, the total, the
sources under ``rtl/`` that hold no point, and every uncovered line and arm in
``build/coverage/uncovered.txt``.

Note that ``make coverage`` reads whatever ``make test`` left in
``build/tests``, so a partial test run after a full one mixes data of two RTL
versions. CI starts from an empty ``build/tests``.

Continuous assignments carry no point in Verilator 5.052, so they are outside
both figures. Expression, toggle and FSM coverage are not measured.

Exclusions are listed in ``lint/coverage_waivers.txt``, one a line, with the
file (or a pattern), the lines and the reason. ``make coverage`` fails on an
entry without a reason and on an entry that matches no point. It also fails on a
module file under ``rtl/`` that holds no point, because no test built it.
The packages hold none and are only listed.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - file
     - lines
     - reason
   * - ``rtl/*.sv``
     - every ``property`` declaration
     - Verilator places a block point on each property declaration and never
       counts it, although the assertions that use the property are checked in
       both simulators. The target fails if one of these points is ever hit.

The figures below were measured by ``make coverage`` in the CI run of a
clean clone, after all 244 Verilator test runs with coverage. The target is
90% of lines and of branches, and both totals meet it.

.. list-table::
   :header-rows: 1
   :widths: 40 15 10 15 10

   * - file
     - lines
     - %
     - branches
     - %
   * - ``rtl/bcr_cordic.sv``
     - 27/27
     - 100.0
     - 4/4
     - 100.0
   * - ``rtl/bcr_cpe.sv``
     - 50/50
     - 100.0
     - 12/12
     - 100.0
   * - ``rtl/bcr_cpe_delay.sv``
     - 13/13
     - 100.0
     - 8/8
     - 100.0
   * - ``rtl/bcr_cpe_pow4.sv``
     - 6/6
     - 100.0
     - 0/0
     - 100.0
   * - ``rtl/bcr_cpe_track.sv``
     - 74/74
     - 100.0
     - 24/24
     - 100.0
   * - ``rtl/bcr_cpe_wsum.sv``
     - 22/22
     - 100.0
     - 2/2
     - 100.0
   * - ``rtl/bcr_delay_line.sv``
     - 10/10
     - 100.0
     - 6/6
     - 100.0
   * - ``rtl/bcr_egress.sv``
     - 115/115
     - 100.0
     - 36/36
     - 100.0
   * - ``rtl/bcr_egress_slots.sv``
     - 66/66
     - 100.0
     - 34/34
     - 100.0
   * - ``rtl/bcr_ingress.sv``
     - 155/155
     - 100.0
     - 48/48
     - 100.0
   * - ``rtl/bcr_nco.sv``
     - 20/20
     - 100.0
     - 12/12
     - 100.0
   * - ``rtl/bcr_nco_lut.sv``
     - 17/17
     - 100.0
     - 0/0
     - 100.0
   * - ``rtl/bcr_nco_phase.sv``
     - 42/50
     - 84.0
     - 14/14
     - 100.0
   * - ``rtl/bcr_nco_rot.sv``
     - 8/8
     - 100.0
     - 0/0
     - 100.0
   * - ``rtl/bcr_pow4.sv``
     - 119/119
     - 100.0
     - 20/20
     - 100.0
   * - ``rtl/bcr_ram_1p.sv``
     - 8/8
     - 100.0
     - 6/6
     - 100.0
   * - ``rtl/bcr_ram_1r1w.sv``
     - 13/13
     - 100.0
     - 10/10
     - 100.0
   * - ``rtl/bcr_regs.sv``
     - 132/134
     - 98.5
     - 16/16
     - 100.0
   * - ``rtl/bcr_side_pipe.sv``
     - 9/9
     - 100.0
     - 2/2
     - 100.0
   * - ``rtl/bcr_solve.sv``
     - 161/161
     - 100.0
     - 64/64
     - 100.0
   * - ``rtl/bcr_solve_dot.sv``
     - 29/29
     - 100.0
     - 2/2
     - 100.0
   * - ``rtl/bcr_solve_fifo.sv``
     - 12/12
     - 100.0
     - 8/8
     - 100.0
   * - ``rtl/bcr_solve_pass.sv``
     - 129/129
     - 100.0
     - 34/34
     - 100.0
   * - ``rtl/bcr_solve_queue.sv``
     - 22/22
     - 100.0
     - 12/12
     - 100.0
   * - ``rtl/bcr_sync.sv``
     - 123/123
     - 100.0
     - 40/40
     - 100.0
   * - ``rtl/bcr_sync_corr.sv``
     - 43/43
     - 100.0
     - 2/2
     - 100.0
   * - ``rtl/bcr_top.sv``
     - 5/5
     - 100.0
     - 2/2
     - 100.0
   * - ``rtl/bcr_xcorr.sv``
     - 301/301
     - 100.0
     - 114/114
     - 100.0
   * - ``rtl/bcr_xcorr_acc.sv``
     - 6/6
     - 100.0
     - 8/8
     - 100.0
   * - ``rtl/bcr_xcorr_csa.sv``
     - 9/9
     - 100.0
     - 0/0
     - 100.0
   * - ``rtl/bcr_xcorr_mac.sv``
     - 118/120
     - 98.3
     - 18/18
     - 100.0
   * - total
     - 1864/1876
     - 99.4
     - 558/558
     - 100.0

The packages (``bcr_pkg.sv``, ``bcr_sincos_pkg.sv``, ``bcr_solve_pkg.sv`` and
``bcr_xcorr_pkg.sv``) hold no point. The uncovered places are these.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - place
     - what is not reached
   * - ``bcr_nco_phase.sv`` 30-37
     - every arm of ``times_small``
   * - ``bcr_regs.sv`` 338-339
     - the saturation of an event counter at its maximum
   * - ``bcr_xcorr_mac.sv`` 51-52
     - one arm of the ``hist_r`` shift

The saturation of bcr_pow4, bcr_cpe_pow4 and bcr_nco_rot is the shared
``saturate`` function of ``bcr_pkg``, which holds no point, so its arms appear
in neither figure and are covered by cover points instead (Cover points). Why
each place above is not reached has not been examined yet. Note that
``times_small`` is called only with the loop index as its factor, so its arms
may have been folded away by Verilator rather than left unexercised.

Cover points
^^^^^^^^^^^^

The cover points of the test plan are covergroups in ``dv/top/tb_cover.sv``,
a module that every top-level build binds to ``bcr_top``. It watches the ports
only. Per-burst facts come from its own tracking of the input framing and from
the output record, and the settings of a burst come from the APB writes it
has seen, with the capture rules of the interface specification (section
Configuration during traffic). A burst whose setting the specification leaves
open is left out of the setting bins. Each bin is sampled when its event is
seen, so its count is the number of events.

The arms of the saturating roundings are covered by cover properties in
``dv/top/tb_sat_cover.sv``, which every top-level build binds to each instance
of bcr_pow4, bcr_cpe_pow4 and bcr_nco_rot. Each one computes the rounded value
from the operands of its call and is hit when the value lies outside the
output range. Verilator names a point of a bound instance by its path with
the differing parts replaced by ``*``, so the X and Y instances of
bcr_cpe_pow4, and the four groups of bcr_nco_rot instances in the NCO and the
carrier phase stage, share one point for each arm. bcr_pow4 has a point for
each arm of X and of Y. The first squaring of a 10-bit symbol can neither
leave the range of its real part nor fall below the range of its imaginary
part (interface specification, Fourth power), so these arms have no cover
point. bcr_pow4 and bcr_cpe_pow4 do not saturate the real part, and an
assertion in each checks both bounds of the first squaring in every test.

The estimate of bcr_solve_pass cannot reach its saturation at the shift of
Bursa-CR (interface specification, Unwrap and least squares), and the module
keeps it only for Bursa-EQ. The assertion ``a_est_reach`` holds the Bursa-CR
estimate within ``2^30 + 2^27`` instead. The unit test ``reach_1`` of
``dv/unit/solve``, in the production and m64 builds, places every lag 4096
LSB inside half a turn from its prediction, on one side for the whole burst,
which the CORDIC's error cannot cross. Its largest estimate in seed 1 is
1,051,650,095 at M = 16 and 1,116,565,903 at M = 64, within 0.05% of the bound
of the specification. A copy of the module with the bound of the assertion
lowered to ``2^29 + 2^27`` failed this test in the team simulator.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - covergroup
     - bins
     - sampled
   * - ``cg_framing``
     - beat with no open burst, start fewer than 3 cycles after an accepted
       start, beat of a discarded burst, truncation by a start, by an early
       start and by an idle cycle
     - on each framing event at the input port
   * - ``cg_record``
     - each fallback reason, reliable estimate written to the table, stored
       value applied, nothing stored, an estimate applied by a later fallback
       of its source, rotations 0 to 3 and sync absent on X
       and on Y, a non-zero slip count, last-beat lanes of 1, 2 to LANES-2,
       LANES-1 and LANES, truncated and overrun records, a burst shorter
       than its N, N of 256 and 1,024 and M of 1, odd and M_MAX on an
       estimated burst, L of 4 and 16
     - on each ``tlast`` beat accepted at the output
   * - ``cg_stall``
     - stalls of 1, 15 to 17 and 32 cycles
     - when a stall ends
   * - ``cg_buffer``
     - buffer full, a burst that lost beats, a lost burst
     - when seen at the output
   * - ``cg_apb``
     - source table access with a wait state, PSLVERR on a write and on a
       read
     - at the end of each access
   * - ``cg_irq``
     - each STATUS bit, read as set while enabled and with ``o_irq`` high
     - on each STATUS read
   * - ``cg_reset``
     - reset with a burst open at the input, reset with output still due,
       input beat and APB access in the first cycle after reset
     - at reset and in the first cycle after it

A stall is a run of cycles with ``o_m_tvalid`` high and ``i_m_tready`` low.
The full buffer is inferred from the ports, because no internal signal is
named for it. A beat accepted at the input reaches the output buffer between
DELAY_BEATS cycles and the first-beat latency bound later
(``DELAY_BEATS + SYNC_WAIT + 48``), and it holds its entry until it leaves.
The bin is hit when, while ``i_m_tready`` stays low, the beat that waited as it
fell and the input beats certain to have reached the buffer since then number
BUF_DEPTH or more. Some of them may have been dropped, which also means that
the buffer was full.

A wait on the source table is an access to an address from 0x400 to 0x7FC
that sees ``o_pready`` low out of reset, because every other access completes
without a wait state.

``make coverage`` prints the hit count of every bin, summed over every
Verilator test of every build, and writes the same table to
``build/coverage/cover_points.txt``. It fails when a bin is neither hit nor
waived, and when the coverage data holds no cover point at all, which means
that the top-level tests were not run in Verilator with coverage. A bin that no
stimulus can reach is waived in ``lint/cover_point_waivers.txt``, one a line,
with the bin's full name (``cg_irq.source.seq_err``) and the reason. An entry
without a reason, an entry that matches no bin and a waived bin that is hit
fail the target. The team simulator runs the same covergroups, but their
counts are not collected from it.

Formal proofs
-------------

Each proof is run by SymbiYosys from the folder its ``.sby`` file expects, into
``build/formal/<proof>/<task>``, with ``formal/run.sh``. A task passes only when
sby exits with 0 and its status is PASS. Every other outcome fails the run: a
failed property, an undecided induction (UNKNOWN), a tool error and a task
stopped at the time limit (``FORMAL_TIMEOUT``, 1800 s a task by default), which
``formal/run.sh`` reports as TIMEOUT.

A depth is the number of cycles a bounded proof (bmc) covers from reset, or the
induction length of an unbounded proof (prove). A cover task passes when every
cover point is reached within its depth.

The CI set below was measured by ``make formal`` in the CI run of a clean
clone of the release, eight tasks at a time on the eight-core machine while
two layouts ran beside it. Every task passed.

.. list-table::
   :header-rows: 1
   :widths: 28 13 9 8 18 10 10

   * - proof
     - task
     - mode
     - depth
     - engine
     - result
     - seconds
   * - ``formal/ingress/delay_line.sby``
     - delay4
     - prove
     - 8
     - smtbmc yices
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - delay5
     - prove
     - 9
     - smtbmc yices
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - delay6
     - prove
     - 10
     - smtbmc yices
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - delay9
     - prove
     - 13
     - smtbmc yices
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - banks7
     - prove
     - 11
     - smtbmc yices
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - banks9
     - prove
     - 13
     - smtbmc yices
     - PASS
     - 1
   * - ``formal/ingress/ingress.sby``
     - lanes8_ci
     - bmc
     - 16
     - abc bmc3
     - PASS
     - 227
   * - ``formal/ingress/ingress.sby``
     - cover8
     - cover
     - 24
     - smtbmc yices
     - PASS
     - 5
   * - ``formal/nco/nco_continuity.sby``
     - lanes8
     - prove
     - 2
     - smtbmc bitwuzla
     - PASS
     - 41
   * - ``formal/nco/nco_continuity.sby``
     - cover8
     - cover
     - 8
     - smtbmc bitwuzla
     - PASS
     - 1
   * - ``formal/xcorr/xcorr.sby``
     - lag_prod
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 2
   * - ``formal/xcorr/xcorr.sby``
     - lag_small
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 2
   * - ``formal/xcorr/xcorr.sby``
     - energy_prod
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 2
   * - ``formal/xcorr/xcorr.sby``
     - energy_small
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 2
   * - ``formal/xcorr/xcorr.sby``
     - csa
     - prove
     - 1
     - smtbmc bitwuzla
     - PASS
     - 2

The ingress proof in CI is bounded at 12 cycles. Its properties are those of
the lanes8 task, which is bounded at 18 cycles, so a failure that first shows
at cycles 13 to 18 is found only by ``make formal-full``, and one that first
shows later is found by neither. At 24 cycles the lanes8 task had reached only
cycle 16 after 16 minutes, so it was cut to 18.

``make formal-full`` runs the CI set with the ingress proof at 18 cycles in
place of 16, and adds five tasks. The table lists every task of the run of
the release RTL, made from a clean clone with five tasks at a time while
``make synth`` and ``make gate`` shared the eight-core machine. The run took 7
minutes, and every task passed.

.. list-table::
   :header-rows: 1
   :widths: 28 13 9 8 18 10 10

   * - proof
     - task
     - mode
     - depth
     - engine
     - result
     - seconds
   * - ``formal/ingress/delay_line.sby``
     - delay4
     - prove
     - 8
     - smtbmc yices
     - PASS
     - 0
   * - ``formal/ingress/delay_line.sby``
     - delay5
     - prove
     - 9
     - smtbmc yices
     - PASS
     - 0
   * - ``formal/ingress/delay_line.sby``
     - delay6
     - prove
     - 10
     - smtbmc yices
     - PASS
     - 0
   * - ``formal/ingress/delay_line.sby``
     - delay9
     - prove
     - 13
     - smtbmc yices
     - PASS
     - 0
   * - ``formal/ingress/delay_line.sby``
     - banks7
     - prove
     - 11
     - smtbmc yices
     - PASS
     - 0
   * - ``formal/ingress/delay_line.sby``
     - banks9
     - prove
     - 13
     - smtbmc yices
     - PASS
     - 1
   * - ``formal/ingress/ingress.sby``
     - lanes8
     - bmc
     - 18
     - abc bmc3
     - PASS
     - 404
   * - ``formal/ingress/ingress.sby``
     - cover8
     - cover
     - 24
     - smtbmc yices
     - PASS
     - 4
   * - ``formal/nco/nco_continuity.sby``
     - lanes8
     - prove
     - 2
     - smtbmc bitwuzla
     - PASS
     - 36
   * - ``formal/nco/nco_continuity.sby``
     - cover8
     - cover
     - 8
     - smtbmc bitwuzla
     - PASS
     - 1
   * - ``formal/xcorr/xcorr.sby``
     - lag_prod
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 1
   * - ``formal/xcorr/xcorr.sby``
     - lag_small
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 1
   * - ``formal/xcorr/xcorr.sby``
     - energy_prod
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 1
   * - ``formal/xcorr/xcorr.sby``
     - energy_small
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 1
   * - ``formal/xcorr/xcorr.sby``
     - csa
     - prove
     - 1
     - smtbmc bitwuzla
     - PASS
     - 2
   * - ``formal/nco/nco_continuity.sby``
     - lanes16
     - bmc
     - 6
     - smtbmc bitwuzla
     - PASS
     - 43
   * - ``formal/nco/nco_continuity.sby``
     - bmc8
     - bmc
     - 8
     - smtbmc bitwuzla
     - PASS
     - 57
   * - ``formal/latency/latency.sby``
     - l64
     - bmc
     - 36
     - abc bmc3
     - PASS
     - 107
   * - ``formal/latency/latency.sby``
     - l32
     - bmc
     - 37
     - abc bmc3
     - PASS
     - 119
   * - ``formal/latency/latency.sby``
     - cover64
     - cover
     - 28
     - smtbmc yices
     - PASS
     - 370

The second lag-pair register raised BACK_CYCLES from 18 to 19, which moved
every bound of the latency proof one cycle later. The depths of l32 and
cover64 were raised by one cycle to keep the two-pass bound in reach.

The 16-lane continuity induction was run once outside the target and passed
after 12 minutes, which is too long for the set, so lanes16 is a bounded run of
6 cycles from reset. It reaches the first two output beats of a burst in both
groups of eight lanes. At 7 cycles it had not finished after 4 minutes. The
bmc8 task is bounded at 8 cycles, because at 10 cycles it ran past 15 minutes.
The lanes8 induction of the CI set is the unbounded proof of the same
properties at 8 lanes.

Estimator latency
^^^^^^^^^^^^^^^^^

The tasks of ``formal/latency/latency.sby`` bound the time from the window's
last z beat at the bcr_xcorr input to the burst's result in the NCO's result
queue (``o_res_push`` of bcr_solve), for a burst that finds the estimator idle.
Such a burst's job starts on its first z beat, and the result of the burst
before it is already in the queue, so no earlier result is outstanding. A job
that starts on arrival behind results that are still draining waits for them,
because results are pushed in burst order, and the bound does not apply to it.
Every burst, idle or not, must have its result at the head of the queue when
its first beat leaves the delay line, which ``a_result_ready_at_first_beat``
and ``a_result_seq_matches`` of bcr_top check in every top-level test. With
B window beats (N/LANES for a full window) the bound is

.. code-block:: text

   L = ceil(M/2) * max(B, SOLVE_PASS_MIN) - B + BACK_CYCLES

in cycles, with SOLVE_PASS_MIN (6) and BACK_CYCLES (19) from bcr_pkg. Counted
from the window's first z beat, the same bound is ceil(M/2) passes of
max(B, SOLVE_PASS_MIN) cycles plus BACK_CYCLES - 1. The last beat reaches
bcr_xcorr FRONT_CYCLES (4) cycles after the input port, so the bound from the
port is L + 4. These 4 cycles (the ingress register and bcr_pow4) are a fixed
pipeline outside the proof. At N=512, M=16 and 64 lanes the bound from the port
is 8 x 8 - 8 + 19 + 4 = 79 cycles, against the 80 beats of the requirement, and
``top/latency`` measures 79 for every burst of the test.

The harness (``latency_check.sv``) holds bcr_xcorr and bcr_solve of a small
build, driven by a model of the ingress tap: one window beat a cycle, first
beats at least START_SPACING cycles apart, N from N_MIN to N_MAX in steps of
64, M from 1 to M_MAX, a window that ends at N/LANES beats or earlier, and the
descriptor with the window's last beat. A burst may be refused at any first
beat, and is admitted only to a free slot. The z beats follow the tap by two
cycles, as in bcr_pow4. The burst's time stamp is free, so the deadline check
may drop any queued job. The deadline is therefore not part of the proof. The
result queue is assumed never to fill, which the NCO's pops ensure and
``a_result_not_full`` of bcr_solve checks in simulation. A free input picks the
burst that is followed from those that find the estimator idle.

The datapath is cut, so the proof is of the control only. These signals are
replaced by values that are free in every cycle:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cut
     - what goes with it
   * - ``acc_next`` in bcr_xcorr_mac
     - the lag sums, with the products, the adder trees and the accumulators
   * - ``pass_done`` in bcr_solve
     - the estimate, quality and flags of bcr_solve_pass, with its CORDICs,
       unwrap, least squares and divider
   * - ``ram_rdata`` and ``tbl_valid_r`` in bcr_solve
     - the source table (the RAM is replaced by ``ram_1p_free.sv``)
   * - z data, C(0) and window store data
     - free inputs of the harness

A cut can only add behaviour, so the bound holds for the real datapath. The
proof says nothing about the values of the result. The RTL is read with its
assertions left out, because Yosys takes none of their property forms, and the
harness is read on its own.

.. list-table::
   :header-rows: 1
   :widths: 12 30 10 12 16 10 10

   * - task
     - build
     - window beats
     - passes
     - bound L (M of 1-2, 3-4)
     - mode
     - depth
   * - l64
     - LANES=64, N_MAX=256, M_MAX=4
     - 4
     - 1 or 2 of 6 cycles
     - 21, 27
     - bmc
     - 36
   * - l32
     - LANES=32, N_MAX=256, M_MAX=4
     - 8
     - 1 or 2 of 8 cycles
     - 19, 27
     - bmc
     - 38
   * - cover64
     - as l64
     - 4
     - 1 or 2 of 6 cycles
     - 21, 27
     - cover
     - 29

The cover task shows that a result can be pushed exactly at the bound
(``c_push_at_bound``, reached in step 28 at depth 29), so the bound is tight,
as it is at the production size. Only M up to 4 (two passes) is in reach. Three
or more passes are not proved.

The proofs are bounded, and a burst counts only if its bound ends within the
depth. In l64 the first window can end at cycle 6, so the proof covers every
burst whose window ends by cycle 8 (M of 3 or 4) or 14 (M of 1 or 2), with
whatever traffic came before it. In l32 the first window ends at cycle 10 at
the earliest, so the proof covers every burst whose window ends by cycle 10 (M
of 3 or 4) or 18 (M of 1 or 2). Deeper runs did not finish in useful time:
l64 spent more than 5 minutes on cycle 39 alone, a 16-lane build (16-beat
windows, M_MAX=4) reached cycle 32 of 60 in just over 3 minutes and slowed from
there, and an unbounded attempt (abc pdr) on that build gave no answer in 20
minutes. The production size (64 lanes, N=512, M=16) is not proved. There the
formula gives 79 cycles from the port, and ``top/latency`` measures 79.

When an abc engine finds a failure in these tasks, sby cannot convert its
trace, and the task ends as ERROR without naming the assertion. The smtbmc
engines name it but are slow here. Against a deliberate bug, yices had not
reached cycle 20 after 8 minutes.

Simulation counterparts
^^^^^^^^^^^^^^^^^^^^^^^

Every proved property also runs as a concurrent assertion in both simulators.
The ingress and delay line proofs read the same check modules that are bound
into the design in simulation, so there the property is the same code. The
other simulation checks are written apart from their proofs, in the RTL or in
a checker under ``formal/``. The bind files are listed in the test directory's
``sim.f``, or for the top-level builds in the shared list ``dv/top/bench.f``.

.. list-table::
   :header-rows: 1
   :widths: 24 26 30 20

   * - property
     - proof (task, mode, depth)
     - assertion in simulation (module, label)
     - compiled by
   * - conservation and order through ingress and the delay line, so that
       every accepted beat leaves the line DELAY cycles after the port and
       nothing else does
     - ``ingress.sby`` lanes8_ci (bmc, 12) and lanes8 (bmc, 18)
     - bcr_ingress_sva ``a_line_valid``, ``a_line_data``, bound into
       bcr_ingress
     - ``unit/ingress`` and its l16, m4, m64 and n256 builds
   * - tag alignment, so that each beat leaves the line with its own
       sideband (first, last, lanes, source, sequence number, truncation)
     - ``ingress.sby`` as above
     - bcr_ingress_sva ``a_line_side``
     - as above
   * - framing events (burst in, framing error, truncated)
     - ``ingress.sby`` as above
     - bcr_ingress_sva ``a_burst_event``, ``a_framing_event``,
       ``a_trunc_event``
     - as above
   * - delay line, whose valid and data leave DELAY cycles after they enter
     - ``delay_line.sby`` delay4, delay5, delay6, delay9, and banks7 and
       banks9 with banks of at most 4 words in series (prove, 8 to 13), and
       out4, out6 and out_banks9 with the registered output (``OUTPUT_REG``)
     - bcr_delay_line_sva ``a_valid``, ``a_data``, bound into bcr_delay_line
     - as above
   * - RAM address range of the delay line's memory
     - the delay line and ingress tasks, through ``ram_1r1w_formal.sv``
       (``a_waddr_range``, ``a_raddr_range``)
     - bcr_ram_1r1w ``a_waddr_range`` and ``a_raddr_range``, bcr_ram_1p
       ``a_addr_range``
     - every test that builds the wrappers, ``unit/ram`` among them
   * - lag-sum accumulator headroom
     - ``xcorr.sby`` lag_prod, lag_small (prove, 4)
     - bcr_xcorr_mac ``a_acc_headroom``, ``a_acc_held``, ``a_adds_per_pass``
     - ``unit/xcorr`` and its builds, every top-level test
   * - energy accumulator headroom
     - ``xcorr.sby`` energy_prod, energy_small (prove, 4)
     - bcr_pow4 ``a_c0_headroom``
     - as above
   * - carry-save reduction keeps the sum of its rows
     - ``xcorr.sby`` csa (prove, 1)
     - bcr_xcorr_csa_sva ``a_sum_kept``, twelve instances bound into
       bcr_xcorr_mac (``u_csa_a0_sva`` to ``u_csa_c3_sva``)
     - ``unit/xcorr`` and its builds
   * - NCO continuity of lane 0 of a first beat, from beat to beat and from
       lane to lane
     - ``nco_continuity.sby`` lanes8 (prove, 2), lanes16 (bmc, 6), bmc8
       (bmc, 8)
     - bcr_nco_phase ``a_first_lane0``, ``a_beat_continuity``,
       ``g_lane_check[*].a_lane_offset``
     - ``unit/nco``, ``unit/nco/l16``, every top-level test
   * - latency bound of the estimator
     - ``latency.sby`` l64 (bmc, 36), l32 (bmc, 38)
     - bcr_latency_sva ``g_track[*].a_latency``, bound into bcr_top
     - every top-level test (``top``, ``top_l16``, ``top_m4``, ``top_m64``,
       ``top_n256``)

Note that ``a_sum_kept`` skips a cycle whose rows hold x, which the team
simulator shows before the first beat. The latency proof follows one burst
chosen by a free input, while bcr_latency_sva follows every burst that finds
the estimator idle, with the same bound and the same test for idle.

Each new check was seen to fail once against a copy of the design with a
deliberate test bug, never against the product.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - check
     - deliberate test bug, in a copy of ``rtl/``
     - seen failing
   * - latency bound, proof and simulation
     - in ``bcr_solve.sv`` the head waits for a second entry in the done
       queue (``done_count > 1`` for ``done_count != '0``)
     - task l64 at cycle 27, with ``a_latency`` as its only assertion, and
       ``top/latency`` with ``g_track[0].a_latency`` as the first error in
       both simulators
   * - delay line, proof and simulation
     - in ``bcr_delay_line.sv`` the write data register loads on
       ``write_valid_r`` instead of ``i_valid``, in the delay line as it was
       before its write register was removed (not repeated since)
     - task delay4 with ``u_sva.a_data`` at cycle 6, and
       ``unit/ingress/directed`` with ``u_delay_line_sva.a_data`` in both
       simulators
   * - ingress checker, proof and simulation
     - in ``bcr_ingress.sv`` ``o_ev_truncated`` is formed without
       ``hold_valid_r``
     - task lanes8_ci with ``u_sva.a_trunc_event`` at cycle 2, and
       ``unit/ingress/directed`` and ``random_1`` with
       ``u_ingress_sva.a_trunc_event`` in both simulators, the only assertion
       to fail
   * - carry-save checker, simulation
     - in ``bcr_xcorr_csa.sv`` the carry row gets a 1 in its lowest bit
     - ``unit/xcorr/basic`` with ``a_sum_kept`` of ``u_csa_a0_sva`` first in
       the team simulator and of ``u_csa_c3_sva`` first in Verilator, and the
       csa task

Mutants
-------

The mutant table (``dv/mutants/table.rst``) holds deliberate test bugs, each
applied to a copy of ``rtl/`` under ``build/mutants``.

``make mutants`` ran the 30 rows in the CI run of the release, and all 30
were killed by a testbench check as the table expects, in 19 s.

Gate-level simulation
---------------------

``make gate`` runs one top-level test on a synthesized netlist and is part of
the release checks, outside CI. It synthesizes the production build
(``rtl/bcr.f``) with the settings of ``make synth``, gives every module of the
netlist the suffix ``_gl`` so that no name meets an RTL module, and runs the
netlist in the team simulator with the platform's regular-threshold cell
models and the macro models of ``dv/models/``. Timing checks and specify
paths are off, and every register starts at x. The test is ``top/smoke``,
with vectors from the same generator command, and the testbench is
``dv/top/tb_top.sv`` with ``TB_DUT`` naming the wrapper
``dv/gate/tb_gate_dut.sv``. The wrapper delays each output by 100 ps, so that
the testbench reads the values from before a clock edge, as it does with the
RTL. ``make gate-sim`` runs the simulation alone on ``GATE_NETLIST``.

The production netlist is simulated rather than the 16-lane one, because it
runs ``smoke`` in under a minute, and the 16-lane build took no less time to
synthesize. Both synthesis runs are dominated by the check state of
bcr_ingress, which synthesis reads and then removes. The 16-lane build can be
chosen in ``dv/gate/gate.mk``.

The run adds two plusargs to the test. ``+x_checks`` makes the testbench check
that o_m_tvalid, o_m_tlast, o_pready, o_pslverr, o_irq and the one-bit flags
of o_m_tuser (first, fallback, no_stored, found_x, found_y, bad, bad_trunc and
bad_overrun) are known in every cycle after the first reset ends, whatever
o_m_tvalid is. ``+skip_latency`` lets the latency lines of ``bursts.txt`` go
unchecked, because the netlist keeps no result queue pushes, and the log then
says how many were not checked. Every beat, APB response and port check is
compared as in the RTL run.

``top_l16/smoke_x_checks`` runs the same X checks on the RTL in CI. Verilator
has two states, so there the X checks cannot fail, and only the run in the
team simulator shows an unknown output.

The production netlist of the release was measured by ``make gate`` from a
clean clone on the eight-core machine while ``make synth-cr`` ran beside it.
Synthesis, at the effort of ``make synth``, took 849 s on three threads and
the simulation of ``smoke`` 24 s. The run passed: every beat, APB response
and port check matched (902 checks), and every control output was known in
every cycle after the end of reset. The netlist has 1,455,814 cells.

Before bcr_egress reset its ``tlast`` and ``tuser`` registers, the same run
failed its X checks on o_m_tlast and the o_m_tuser flags, which were x from
the end of reset until the first output beat. Copies of those netlists whose
bcr_egress instance was tied out of reset failed the X check with o_m_tvalid
unknown from cycle 4 on, so the check can fail. The 16-lane build was last
run before these changes (421,190 cells, 14 s for ``smoke``) and is not
measured here.

CI time
-------

``.ci/run`` on a clean clone of the release, with an empty ``HOME``, passed
in 893 s (15 min) on the eight-core build machine, while two layouts took six
cores beside it. That covers the package installs and ``make -k ci`` with its
488 test runs in both simulators, the coverage report, the 15 proof tasks of
``make formal`` (the longest, the bounded ingress proof, took 227 s) and the
30 mutants. A second run, on a clean clone of the release with only document
changes to come and nothing beside it, passed in 658 s (11 min). The steps
were not timed one by one. The CI limit is 120 minutes
and the aim is 30 minutes.

Coverage instrumentation made the Verilator build of ``dv/unit/solve`` about
14% longer (69 s against 60 s) and its 26 runs about 2% longer, so ``make
test`` always builds with it. ``make test COVERAGE=0`` builds without it.
