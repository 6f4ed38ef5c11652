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

``make formal-full`` runs the proofs at full depth and is not part of CI.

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
sby exits with 0 and its status is PASS.

The CI set below was measured by ``make formal`` in a full CI run, with all
thirteen tasks in parallel on eight cores. A depth is the number of cycles a
bounded proof (bmc) covers from reset, or the induction length of an unbounded
proof (prove). Every task passed.

.. list-table::
   :header-rows: 1
   :widths: 26 16 12 10 12 12

   * - proof
     - task
     - mode
     - depth
     - result
     - seconds
   * - ``formal/ingress/delay_line.sby``
     - delay4
     - prove
     - 8
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - delay5
     - prove
     - 9
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - delay6
     - prove
     - 10
     - PASS
     - 1
   * - ``formal/ingress/delay_line.sby``
     - delay9
     - prove
     - 13
     - PASS
     - 1
   * - ``formal/ingress/ingress.sby``
     - lanes8_ci
     - bmc
     - 16
     - PASS
     - 121
   * - ``formal/ingress/ingress.sby``
     - cover8
     - cover
     - 24
     - PASS
     - 11
   * - ``formal/nco/nco_continuity.sby``
     - lanes8
     - prove
     - 2
     - PASS
     - 68
   * - ``formal/nco/nco_continuity.sby``
     - cover8
     - cover
     - 8
     - PASS
     - 2
   * - ``formal/xcorr/xcorr.sby``
     - lag_prod
     - prove
     - 4
     - PASS
     - 3
   * - ``formal/xcorr/xcorr.sby``
     - lag_small
     - prove
     - 4
     - PASS
     - 3
   * - ``formal/xcorr/xcorr.sby``
     - energy_prod
     - prove
     - 4
     - PASS
     - 3
   * - ``formal/xcorr/xcorr.sby``
     - energy_small
     - prove
     - 4
     - PASS
     - 3
   * - ``formal/xcorr/xcorr.sby``
     - csa
     - prove
     - 1
     - PASS
     - 5

The ingress proof in CI is bounded at 16 cycles. Its properties are those of
the lanes8 task, which is bounded at 24 cycles, so a failure that first shows
between cycle 17 and cycle 24 is found only by ``make formal-full``.

``make formal-full`` runs the same set with the ingress proof at 24 cycles and
adds the nco tasks lanes16 (prove, depth 2) and bmc8 (bmc, depth 10). None of
the three was run to completion for this page. Outside CI, lanes16 was stopped
with its induction step still open after five minutes, and bmc8 after four and
a half minutes at step 8 of 10.

Mutants
-------

The mutant table (``dv/mutants/table.rst``) holds deliberate test bugs, each
applied to a copy of ``rtl/`` under ``build/mutants``.

``make mutants`` ran the 30 rows in a full CI run, and all 30 were killed as
the table expects, in 18 s.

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

The figures below were measured by ``make gate`` and by ``make gate-sim``
with ``GATE_ARGS=+max_errors=100000``, so that the run went on to its end, on
a shared machine. The 16-lane build was run with the settings of the note in
``dv/gate/gate.mk``, on the RTL as it was before the final dot product of
bcr_solve took 12-bit chunks, and its synthesis ran while the machine was
more heavily loaded.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - synthesis (s)
     - simulation of ``smoke`` (s)
     - result
   * - production
     - 1,440,271
     - 506
     - 27
     - no mismatch in beats, APB responses or port checks; X checks fail in
       cycles 4 to 234
   * - 16-lane
     - 421,190
     - 948
     - 14
     - no mismatch in beats, APB responses or port checks; X checks fail in
       cycles 4 to 621

The X checks fail on o_m_tlast and the o_m_tuser flags, which are x from the
end of reset until the first output beat, as in the RTL, because bcr_egress
loads them without a reset. ``make gate`` therefore fails, and
``top_l16/smoke_x_checks`` is a listed known issue. Copies of both netlists
whose bcr_egress instance was tied out of reset failed the X check with
o_m_tvalid unknown from cycle 4 on, which the netlists as synthesized never
show.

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
