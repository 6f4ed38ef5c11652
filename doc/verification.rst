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
   * - ``make test``
     - every test of every ``tests.txt`` under ``dv/``, in both simulators,
       with the Verilator builds carrying line and branch coverage
     - a test fails that is not a listed known issue
   * - ``make elab``
     - the elaboration check of the production build
     - any error
   * - ``make coverage``
     - merges the coverage data that ``make test`` left and reports it for
       ``rtl/*.sv``
     - lines or branches under 90%, or a waiver that is malformed, unused or
       hit
   * - ``make formal``
     - the CI set of proofs, eight at a time
     - any result other than PASS, including a time-out (1800 s a task)
   * - ``make mutants``
     - the rows of the mutant table, in the team simulator
     - a row of a joined unit whose result is not the expected one

``make formal-full`` runs the longer proofs described under Formal proofs and
is not part of CI.

Coverage
--------

The Verilator test binaries are built with ``--coverage-line``, which places a
counter on every procedural block and on every arm of an ``if`` and a
``case``. Each test writes ``coverage.dat`` into its own build folder.
``make coverage`` merges every ``coverage.dat`` under
``build/tests/verilator`` and counts only sources under ``rtl/``, so the
testbenches and the macro models are left out. A point is counted once for its
place in the source, summed over every instance and parameter set. A line is
covered when a block that spans it was entered, and a branch when its arm was
taken. The report lists each file, the total, the sources under ``rtl/`` that
hold no point, and every uncovered line and arm in
``build/coverage/uncovered.txt``.

Note that ``make coverage`` reads whatever ``make test`` left in
``build/tests``, so a partial test run after a full one mixes data of two RTL
versions. CI starts from an empty ``build/tests``.

Continuous assignments carry no point in Verilator 5.052, so they are outside
both figures. Expression, toggle and FSM coverage are not measured, and the
cover points of the test plan are not yet collected by this target.

Exclusions are listed in ``lint/coverage_waivers.txt``, one a line, with the
file (or a pattern), the lines and the reason. ``make coverage`` fails on an
entry without a reason and on an entry that matches no point.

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

The figures below were measured by ``make coverage`` after a full
``make test`` of all 200 tests in Verilator. The target is 90% of lines and of
branches, and both totals meet it. Without the property waiver the line total
is 84.9% (1884 of 2219), while the branch total is unchanged.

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
     - 64/65
     - 98.5
     - 17/18
     - 94.4
   * - ``rtl/bcr_cpe_cordic.sv``
     - 27/27
     - 100.0
     - 4/4
     - 100.0
   * - ``rtl/bcr_cpe_delay.sv``
     - 13/13
     - 100.0
     - 8/8
     - 100.0
   * - ``rtl/bcr_cpe_pow4.sv``
     - 14/18
     - 77.8
     - 4/8
     - 50.0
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
     - 26/26
     - 100.0
     - 14/14
     - 100.0
   * - ``rtl/bcr_egress.sv``
     - 116/116
     - 100.0
     - 38/38
     - 100.0
   * - ``rtl/bcr_egress_slots.sv``
     - 66/66
     - 100.0
     - 34/34
     - 100.0
   * - ``rtl/bcr_ingress.sv``
     - 159/159
     - 100.0
     - 50/50
     - 100.0
   * - ``rtl/bcr_nco.sv``
     - 39/40
     - 97.5
     - 17/18
     - 94.4
   * - ``rtl/bcr_nco_lut.sv``
     - 17/17
     - 100.0
     - 0/0
     - -
   * - ``rtl/bcr_nco_phase.sv``
     - 42/50
     - 84.0
     - 14/14
     - 100.0
   * - ``rtl/bcr_nco_rot.sv``
     - 10/12
     - 83.3
     - 2/4
     - 50.0
   * - ``rtl/bcr_pow4.sv``
     - 108/114
     - 94.7
     - 26/28
     - 92.9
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
     - 130/132
     - 98.5
     - 14/14
     - 100.0
   * - ``rtl/bcr_solve.sv``
     - 154/154
     - 100.0
     - 62/62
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
     - 259/259
     - 100.0
     - 106/106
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
     - -
   * - ``rtl/bcr_xcorr_mac.sv``
     - 118/120
     - 98.3
     - 18/18
     - 100.0
   * - **total**
     - 1884/1910
     - 98.6
     - 582/592
     - 98.3

The packages (``bcr_pkg.sv``, ``bcr_sincos_pkg.sv``, ``bcr_solve_pkg.sv`` and
``bcr_xcorr_pkg.sv``) hold no point. The uncovered places are these.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - place
     - what is not reached
   * - ``bcr_cpe_pow4.sv`` 21-35, ``bcr_pow4.sv`` 57-71,
       ``bcr_nco_rot.sv`` 17-21
     - the saturating arms of the rounding and saturation functions
   * - ``bcr_cpe.sv`` 58-59, ``bcr_nco.sv`` 35-36
     - the full-beat arm of ``lane_count`` (not the last beat, or a lane count
       of 0 or above LANES)
   * - ``bcr_nco_phase.sv`` 30-37
     - every arm of ``times_small``
   * - ``bcr_regs.sv`` 330-331
     - the saturation of an event counter at its maximum
   * - ``bcr_xcorr_mac.sv`` 49-50
     - one arm of the ``hist_r`` shift

Why each place is not reached has not been examined yet. Note that
``times_small`` is called only with the loop index as its factor, so its arms
may have been folded away by Verilator rather than left unexercised.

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

The CI set below was measured by ``make formal``, with the thirteen tasks
eight at a time on the shared eight-core machine (load average between 10 and
20). Every task passed, in 4 minutes in all.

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
   * - ``formal/ingress/ingress.sby``
     - lanes8_ci
     - bmc
     - 16
     - abc bmc3
     - PASS
     - 228
   * - ``formal/ingress/ingress.sby``
     - cover8
     - cover
     - 24
     - smtbmc yices
     - PASS
     - 8
   * - ``formal/nco/nco_continuity.sby``
     - lanes8
     - prove
     - 2
     - smtbmc bitwuzla
     - PASS
     - 44
   * - ``formal/nco/nco_continuity.sby``
     - cover8
     - cover
     - 8
     - smtbmc bitwuzla
     - PASS
     - 2
   * - ``formal/xcorr/xcorr.sby``
     - lag_prod
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 3
   * - ``formal/xcorr/xcorr.sby``
     - lag_small
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 3
   * - ``formal/xcorr/xcorr.sby``
     - energy_prod
     - prove
     - 4
     - smtbmc bitwuzla
     - PASS
     - 3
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
     - 3

The ingress proof in CI is bounded at 16 cycles. Its properties are those of
the lanes8 task, which is bounded at 18 cycles, so a failure that first shows
at cycle 17 or 18 is found only by ``make formal-full``, and one that first
shows later is found by neither. At 24 cycles the lanes8 task had reached only
cycle 16 after 16 minutes, so it was cut to 18.

``make formal-full`` runs the CI set with the ingress proof at 18 cycles in
place of 16, and adds five tasks. The table lists the longer ingress run and
the five. They were measured by ``make formal-full`` with eight tasks at a time
on the shared eight-core machine (load average between 11 and 16). All 18 tasks
passed, in 10 minutes in all. An earlier run under a load average near 30 took
16 minutes.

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
   * - ``formal/ingress/ingress.sby``
     - lanes8
     - bmc
     - 18
     - abc bmc3
     - PASS
     - 555
   * - ``formal/nco/nco_continuity.sby``
     - lanes16
     - bmc
     - 6
     - smtbmc bitwuzla
     - PASS
     - 87
   * - ``formal/nco/nco_continuity.sby``
     - bmc8
     - bmc
     - 8
     - smtbmc bitwuzla
     - PASS
     - 107
   * - ``formal/latency/latency.sby``
     - l64
     - bmc
     - 36
     - abc bmc3
     - PASS
     - 229
   * - ``formal/latency/latency.sby``
     - l32
     - bmc
     - 37
     - abc bmc3
     - PASS
     - 198
   * - ``formal/latency/latency.sby``
     - cover64
     - cover
     - 28
     - smtbmc yices
     - PASS
     - 591

The 16-lane continuity induction was run once outside the target and passed
after 12 minutes, which is too long for the set, so lanes16 is a bounded run of
6 cycles from reset. It reaches the first two output beats of a burst in both
groups of eight lanes. At 7 cycles it had not finished after 4 minutes. The
bmc8 task is bounded at 8 cycles, because at 10 cycles it ran past 15 minutes.
The lanes8 induction of the CI set is the unbounded proof of the same
properties at 8 lanes.

Estimator latency
~~~~~~~~~~~~~~~~~

The tasks of ``formal/latency/latency.sby`` bound the time from the window's
last z beat at the bcr_xcorr input to the burst's result in the NCO's result
queue (``o_res_push`` of bcr_solve), for a burst whose job starts on its first
z beat, that is a burst that finds the estimator idle. With B window beats
(N/LANES for a full window) the bound is

.. code-block:: text

   L = ceil(M/2) * max(B, SOLVE_PASS_MIN) - B + BACK_CYCLES

in cycles, with SOLVE_PASS_MIN (6) and BACK_CYCLES (18) from bcr_pkg. Counted
from the window's first z beat, the same bound is ceil(M/2) passes of
max(B, SOLVE_PASS_MIN) cycles plus BACK_CYCLES - 1. The last beat reaches
bcr_xcorr FRONT_CYCLES (4) cycles after the input port, so the bound from the
port is L + 4. These 4 cycles (the ingress register and bcr_pow4) are a fixed
pipeline outside the proof. At N=512, M=16 and 64 lanes the bound from the port
is 8 x 8 - 8 + 18 + 4 = 78 cycles, against the 80 beats of the requirement, and
``top/latency`` measures 78 for every burst of the test.

The harness (``latency_check.sv``) holds bcr_xcorr and bcr_solve of a small
build, driven by a model of the ingress tap: one window beat a cycle, first
beats at least START_SPACING cycles apart, N from N_MIN to N_MAX in steps of 64,
M from 1 to M_MAX, a window that ends at N/LANES beats or earlier, and the
descriptor with the window's last beat. A burst may be refused at any first
beat, and is admitted only to a free slot. The z beats follow the tap by two
cycles, as in bcr_pow4. The burst's time stamp is free, so the deadline check
may drop any queued job. The result queue is assumed never to fill, which the
NCO's pops ensure and ``a_result_not_full`` of bcr_solve checks in simulation.
A free input picks the burst that is followed, so every burst is covered.

The datapath is cut, so the proof is of the control only. These signals are
replaced by values that are free in every cycle:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cut
     - what goes with it
   * - ``acc_nxt`` in bcr_xcorr_mac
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
     - 20, 26
     - bmc
     - 36
   * - l32
     - LANES=32, N_MAX=256, M_MAX=4
     - 8
     - 1 or 2 of 8 cycles
     - 18, 26
     - bmc
     - 37
   * - cover64
     - as l64
     - 4
     - 1 or 2 of 6 cycles
     - 20, 26
     - cover
     - 28

The cover task shows that a result can be pushed exactly at the bound
(``c_push_at_bound``, reached at cycle 27), so the bound is tight, as it is at
the production size. Only M up to 4 (two passes) is in reach. Three or more
passes are not proved.

The proofs are bounded, and a burst counts only if its bound ends within the
depth. In l64 the first window can end at cycle 6, so the proof covers every
burst whose window ends by cycle 9 (M of 3 or 4) or 15 (M of 1 or 2), with
whatever traffic came before it. In l32 the first window ends at cycle 10 at
the earliest, which leaves no earlier traffic for M of 3 or 4. Deeper runs did
not finish in useful time: l64 spent more than 5 minutes on cycle 39 alone, a
16-lane build (16-beat windows, M_MAX=4) reached cycle 32 of 60 in just over
3 minutes and slowed from there, and an unbounded attempt (abc pdr) on that
build gave no answer in 20 minutes. The production size (64 lanes, N=512,
M=16) is not proved. There the formula gives 78 cycles from the port, and
``top/latency`` measures 78.

When an abc engine finds a failure in these tasks, sby cannot convert its
trace, and the task ends as ERROR without naming the assertion. The smtbmc
engines name it but are slow here. Against a deliberate bug, yices had not
reached cycle 20 after 8 minutes.

Simulation counterparts
~~~~~~~~~~~~~~~~~~~~~~~

Every proved property also runs as a concurrent assertion in both simulators.
The ingress and delay line proofs read the same check modules that are bound
into the design in simulation, so there the property is the same code. The
other simulation checks are written apart from their proofs, in the RTL or in
a checker under ``formal/``. The bind files are listed in the test directory's
``sim.f``.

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
     - ``ingress.sby`` lanes8_ci (bmc, 16) and lanes8 (bmc, 24)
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
     - ``delay_line.sby`` delay4, delay5, delay6, delay9 (prove, 8 to 13)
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
     - ``latency.sby`` l64 (bmc, 36), l32 (bmc, 37)
     - bcr_latency_sva ``g_track[*].a_latency``, bound into bcr_top
     - every top-level test (``top``, ``top_l16``, ``top_m4``, ``top_m64``,
       ``top_n256``)

Note that ``a_sum_kept`` skips a cycle whose rows hold x, which the team
simulator shows before the first beat. The latency proof follows one burst
chosen by a free input, while bcr_latency_sva follows every burst that finds
the estimator idle, with the same bound.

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
       ``write_valid_r`` instead of ``i_valid``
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

``make mutants`` ran the 30 rows in a full CI run, and all 30 were killed as
the table expects, in 18 s.

CI time
-------

A full ``make -k ci``, started with ``build/tests``, ``build/formal`` and
``build/mutants`` empty and the compiler cache kept, passed in 846 s (14 min)
on the eight-core build machine, while a synthesis run shared the machine. The
CI limit is 120 minutes and the aim is 30 minutes.

.. list-table::
   :header-rows: 1

   * - step
     - minutes
   * - ``lint`` and ``test`` (400 runs, Verilator built with coverage)
     - 11.7
   * - ``elab`` and ``coverage``
     - 0.1
   * - ``formal``
     - 2.0
   * - ``mutants``
     - 0.3

Coverage instrumentation made the Verilator build of ``dv/unit/solve`` about
14% longer (69 s against 60 s) and its 26 runs about 2% longer, so ``make
test`` always builds with it. ``make test COVERAGE=0`` builds without it.
