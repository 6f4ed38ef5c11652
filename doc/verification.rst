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
       with the Verilator builds carrying line, branch and user coverage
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

The figures below were measured by ``make coverage`` after a run of all 204
tests in Verilator with coverage. The target is 90% of lines and of branches,
and both totals meet it. Without the property waiver the line total is 84.6%
(1857 of 2194), while the branch total is unchanged.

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
     - 1857/1883
     - 98.6
     - 578/588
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
   * - ``bcr_cpe.sv`` 62-63, ``bcr_nco.sv`` 35-36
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
