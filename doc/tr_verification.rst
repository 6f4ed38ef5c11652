Bursa-TR verification
=====================

Bursa-TR's units are checked by their own testbenches under ``dv/tr/unit``,
each against vectors from the Bursa-TR reference model, and by the proofs and
planted faults below. The proofs run SymbiYosys on the RTL at small sizes,
and the same checkers are bound into the unit testbenches, where they run at
every build's parameters in both simulators.

Testbenches
-----------

The top-level testbench (``dv/tr/top/tb.sv``) drives bcr_tr_top with vectors
that the bit-accurate model writes before each run (``dv/tr/model/trgen.py``)
and compares every output beat, ``tuser`` field, ``tlast``, both records,
``o_g_tready``, every APB response and the interrupt with the model at their
cycles. The input comes from the channel model at two samples per symbol.

.. list-table::
   :header-rows: 1

   * - folder
     - build
     - tests
   * - ``tr/top``
     - production
     - mid_window, window_edges, alignment, closest, long_burst, levels,
       dgd15, disp340, settings_write, reset_mid, not_sent, refusals, apb,
       random_1 and reset_sweep (resets of one cycle at every cycle from 8
       before a burst's first output beat to 8 after the last beat of the
       burst behind it, each followed by a grant offered in the first cycle
       after the reset)
   * - ``tr/top_l16``
     - 16 lanes, TR_W_MAX 32, D 32
     - the same cases with grant_queue, short_burst, clipped, drift_limit,
       gaps, random_2, random_3 and rand_init (a reset in mid-burst from a
       random start)
   * - ``tr/top_w32``, ``tr/top_d32``
     - TR_W_MAX 32, D 32
     - closest and mid_window, mid_window and levels
   * - ``tr/targets``, ``tr/targets/l16``
     - production, 16 lanes
     - latency, level, endtoend_short, throughput_closest (Targets)

Each unit has a testbench of its own under ``dv/tr/unit`` whose vectors come
from a model of the unit's part of the specification: ingress (grant checks
and their order, the queue, spans, the hand-over cycle, the delay line),
detect (window edges, peaks at beat boundaries, levels, windows back to back,
the fine offset), timing (trace, determinant and weak beats, the drift limit
both ways, H = 1 and 8, not-found bursts, closest spacing), interp (every
shift and phase, gains and saturation, the longest burst), egress (framing,
partial beats, records) and regs (every register, errors, W1C, counters).
Every folder has a test with a reset in mid-traffic and one from a random
start.

``make test`` runs every folder in the team simulator and the 16-lane folders
in Verilator, which gives Bursa-TR's coverage. The Verilator runs of the
other builds are under ``make test-verilator``, and the detector's production
test under ``make test-long``.

Proofs
------

Every proof reads the RTL at 8 lanes with TR_W_MAX 4 and TR_D 8
(``+define+BCR_LANES=8``, ``BCR_TR_W_MAX=4``, ``BCR_TR_D=8``), where
TR_DL_CYCLES is 41, except the tasks whose names end in 64, which read the
production build. The units' own checks are named properties with
implications, which the proof reader does not take, so each unit is read
alone with its assertions left out (``--ignore-assertions``) and the checker
is read after it. A proof starts in reset, and every input that the checker
does not constrain is free.

Each checker is a model of the interface specification written as clocked
assertions of one expression, so the same file holds the proof's properties
and the testbench's concurrent assertions.

.. list-table::
   :header-rows: 1

   * - checker, bound into
     - property
     - assertions
   * - ``bcr_tr_ingress_sva``, ``dv/tr/unit/ingress``
     - ``o_g_tready``, the time, and every beat on the beat stream a cycle
       after the port with its index, a beat of zeros without ``tvalid``
     - ``a_ready``, ``a_now``, ``a_beat_valid``, ``a_beat``,
       ``a_track_beat``
   * -
     - one window per accepted grant, in order, in cycle cyc(FB) + 1, with
       its grant, FB, LB and sequence number
     - ``a_win_start``, ``a_win``
   * -
     - the grant, refusal and gap events of every cycle, with the refusals
       checked in the specification's order
     - ``a_events``
   * -
     - every beat leaves the delay line TR_DL_CYCLES after the port, with its
       index and data, in order, and nothing leaves it before the line has
       filled after reset
     - ``a_dl_valid``, ``a_dl_idx``, ``a_dl_beat``
   * - ``bcr_tr_interp_sva``, ``dv/tr/unit/interp``
     - one burst of J = ceil(L / LANES) beats per descriptor, with ``first``,
       ``last``, ``lanes`` and ``src``, the start record on the first beat
       and the end record on the last, TR_INTERP_PIPE cycles after the beat
       starts, one phase pop per beat and one descriptor pop per burst
     - ``a_phase_pop``, ``a_desc_pop``, ``a_valid``, ``a_side``
   * - ``bcr_tr_egress_sva``, ``dv/tr/unit/egress``
     - each beat a cycle later at the port, lanes from ``lanes`` up zero in
       the last beat, ``tuser`` and ``tlast``, both records with their
       valids, zero outside bursts, and the limit event
     - ``a_tvalid``, ``a_idle``, ``a_tdata``, ``a_tuser``, ``a_srec``,
       ``a_erec``, ``a_events``
   * - ``bcr_tr_timing_sva``, ``dv/tr/unit/timing``
     - the drift of every phase entry that leaves the unit lies within one
       symbol (2^16) of the burst's first phase
     - ``a_drift``
   * - ``bcr_tr_limit_sva``, ``dv/tr/unit/timing``
     - a model of the phase rule, unwrap and drift limit in 24-bit integers,
       fed with the rule stage's control word, tests and phases: the unit's
       phase, base and flag equal the model's, the base lies within 16 bits
       and the phase within one symbol of it, and every phase entry pushed
       carries the model's drift and flag
     - ``a_phase_exact``, ``a_phase_held``, ``a_tail_armed``,
       ``a_entry_armed``, ``a_entry_drift``
   * -
     - after reset the rule stage sees a burst's first beat before any other
       beat (assumed in the proof)
     - ``a_first_beat``
   * - ``bcr_tr_window_shadow``, ``dv/tr/unit/timing``
     - keeps every beat's tone beside the history and gives the exact sums of
       each window read, which holds 1 to 2 TR_H_MAX + 1 beats
     - ``a_window_beats``
   * - ``bcr_tr_window_sva``, in the shadow
     - each of the ten window sums and the total power A equal the exact
       sums of the window's tones
     - ``a_window``, ``a_power``
   * - ``bcr_tr_corr_sva``, ``dv/tr/unit/detect``
     - both parts of C of every candidate equal the exact sum of their D - 1
       terms two cycles later
     - ``a_corr_re``, ``a_corr_im``
   * -
     - each ones row counts the negated terms of its tree (assumed in the
       proof)
     - ``a_corr_ones``
   * - ``bcr_tr_energy_sva``, ``dv/tr/unit/detect``
     - E of every candidate equals the exact sum of its D samples, STAGES
       cycles later
     - ``a_energy``
   * - ``bcr_tr_rows_sva``, bcr_tr_detect_corr in ``corr8_lemmas``
     - for every candidate and part, row k - 1 plus the term's sign bit is
       term k modulo 2^TR_C_W, the last row is the ones input, and every
       term lies within 2^TR_Z_W
     - ``a_rows_re``, ``a_rows_im``, ``a_rows_ones``, ``a_rows_range``
   * - ``bcr_tr_sum_sva``, each bcr_tr_detect_sum in ``corr8_lemmas``
     - each group of three rows and the sum and carry rows it gives have the
       same sum modulo 2^W, each row left over passes unchanged, each level
       takes the rows of the one before (after the register, those of the
       cycle before), and the output is the sum of the last two rows a
       cycle later
     - ``a_sum_group``, ``a_sum_rest``, ``a_sum_link``, ``a_sum_in``,
       ``a_sum_out``

In the testbench the ingress checker follows one beat at a time through the
delay line, the next as soon as the one before has left it, and checks the
index of every beat that leaves.

The grant model forms the differences to FB as three-operand sums and LB
split at the beat boundary, as the unit does, because the bounded proof
with the specification's forms had not passed step 11 after 5 minutes. The
task ``identity`` proves both forms equal to the specification's formulas
for every T0, W, L and beat index.

The interpolator and the egress are proved together (``formal/tr_burst``).
The stream and the queues of that proof keep the timing unit's side of the
interface: a descriptor arrives after two delayed beats, names a beat that
has not gone by and stays until its last beat is popped, and the shift stays
within TR_SHIFT_MAX. Together with the window check of the ingress, this
gives one output burst per accepted grant, in order, with its length and
tags, for every detector and timing unit that passes each window's grant,
sequence number and length on to one descriptor. That step is left to the
detector's and the timing unit's testbenches.

.. list-table::
   :header-rows: 1

   * - task
     - mode, depth
     - engine
     - set
     - seconds
     - left out
   * - ``tr_ingress/grants8_ci``
     - bmc, 12
     - smtbmc bitwuzla
     - ``make formal``
     - 94
     - the delay line, which is a free stand-in here. The second window is
       first reached in step 11, so the bound sees two windows and never a
       full queue.
   * - ``tr_ingress/line8_ci``
     - bmc, 44
     - smtbmc yices
     - ``make formal``
     - 126 (84 of CPU)
     - grants, which are tied off, and any reset after the first. Only the
       first beats after reset reach the line's output within the bound, so
       the line's first pass alone is checked.
   * - ``tr_ingress/identity``
     - bmc, 1
     - smtbmc bitwuzla
     - ``make formal``
     - 2
     - nothing, the forms are combinational
   * - ``tr_ingress/count8``
     - prove, k-induction 4
     - smtbmc yices
     - ``make formal``
     - 2
     - the checker's model. The queue's count is joined to the proof after
       flattening, and ``a_count_range``, ``a_pop_held`` and
       ``a_ready_room`` hold it within 0 to TR_GRANTS in every reachable
       state.
   * - ``tr_ingress/cover8``
     - cover, 20
     - smtbmc yices
     - ``make formal``
     - 8
     - reaches a late and an order refusal, an overlap, the second window and
       a full queue (step 19)
   * - ``tr_ingress/grants8``
     - bmc, 16
     - smtbmc bitwuzla
     - ``make formal-full``
     - 900
     - as grants8_ci, four steps deeper and still short of a full queue
   * - ``tr_burst/bmc8_ci``
     - bmc, 20
     - abc bmc3
     - ``make formal``
     - 33
     - the lane sums and the scaled taps, which are free stand-ins, so the
       values in lanes below ``lanes`` are not checked
   * - ``tr_burst/beats8``
     - prove, k-induction 12
     - smtbmc yices
     - ``make formal``
     - 4
     - the side information and the egress. The beat counter's state is
       joined to the checker by three lemmas (``a_lemma_busy``,
       ``a_lemma_left``, ``a_lemma_held``), so the count is proved for every
       L up to TR_L_MAX.
   * - ``tr_burst/cover8``
     - cover, 24
     - smtbmc yices
     - ``make formal``
     - 12
     - reaches a second burst and a last beat with fewer than LANES lanes
   * - ``tr_burst/bmc8``
     - bmc, 32
     - abc bmc3
     - ``make formal-full``
     - 95
     - as bmc8_ci
   * - ``tr_drift/limit8``
     - prove, k-induction 3
     - smtbmc yices
     - ``make formal``
     - 18
     - how the rule's inputs and the control words are formed, which are cut
       to free values (Drift), and the order of first beats, which is assumed
   * - ``tr_drift/limit64``
     - prove, k-induction 3
     - smtbmc yices
     - ``make formal-full``
     - 22
     - as limit8, in the production build
   * - ``tr_headroom/window8``
     - prove, k-induction 4
     - smtbmc yices
     - ``make formal``
     - 10
     - the history and its addressing: the two entries read for a window are
       cut to free values that differ by a free exact sum (Headroom)
   * - ``tr_headroom/window64``
     - prove, k-induction 4
     - smtbmc yices
     - ``make formal-full``
     - 12
     - as window8, in the production build
   * - ``tr_headroom/energy8``
     - bmc, 6
     - smtbmc yices
     - ``make formal-full``
     - 665
     - nothing within the energy unit. The trees have no feedback, so every
       state from step 4 on is reached from free samples, and the check in
       the last step covers all later cycles.
   * - ``tr_headroom/corr8_lemmas``
     - prove
     - abc fraig; pdr
     - ``make formal-full``
     - 410
     - the weight decode, whose keep, form and sign are free, and the ones
       rows' count, which the lemmas do not need and the combination below
       takes as given. The lemmas cover every candidate, both parts and all
       32 trees in every cycle; they are combined into the exact sums by
       the reasoning under Headroom, not by the tool.
   * - ``tr_headroom/corr8``
     - bmc, 4
     - smtbmc yices
     - neither
     - not finished in 1,800
     - the direct form of corr8_lemmas' result, ``a_corr_re`` and
       ``a_corr_im`` at the outputs: as corr8_lemmas. The bound would cover
       all later cycles, as for energy8.

The seconds are wall-clock times of each task run alone with ``sby`` on a
machine shared with other jobs. Every task in the table with a time passed.

The burst's beat count and the ingress queue's count are proved by
induction, because a burst of TR_L_MAX symbols and a full queue lie beyond
the CI bounds. The time, the timestamps, the beat indices, the sequence
numbers and the queue and table pointers wrap by design and are not
accumulators.

Headroom
~~~~~~~~

The sums below gather values over many terms or beats. Each is checked
exact, so that none wraps, by the proofs and simulation checks listed:

.. list-table::
   :header-rows: 1

   * - sum
     - unit, width
     - proof
   * - C, both parts of each candidate
     - bcr_tr_detect_corr, TR_C_W
     - ``a_corr_re`` and ``a_corr_im`` in every detector build, the bound
       here, and ``corr8_lemmas`` at 8 lanes and D = 8, whose lemmas give
       the exact sums as shown below (the direct form, ``corr8``, does not
       finish). C is an adder tree over the
       D - 1 terms of one candidate, formed anew for every candidate, not a
       running sum. A term is at most 2^TR_Z_W in magnitude, and
       (D - 1) 2^TR_Z_W lies below 2^(TR_C_W - 1) for every D because
       TR_C_W = TR_Z_W + 2 + log2(D).
   * - E of each candidate
     - bcr_tr_detect_energy, TR_ES_W + j at level j
     - ``energy8``, and ``a_energy`` in every detector build. Level j holds
       sums of 2^j samples below 2^TR_ES_W each.
   * - window sums of the ten tone fields, and A
     - bcr_tr_timing_engine, TR_TSUM_W and TR_TSUM_W + 2
     - ``window8`` and ``window64``, and ``a_window`` and ``a_power`` in the
       timing unit's builds. A window holds at most 2 TR_H_MAX + 1 beats of
       TR_TONE_W-bit fields.
   * - the burst's phase (unwrap)
     - bcr_tr_timing_engine, TR_PHI_W
     - ``limit8`` and ``limit64`` (``a_phase_exact``): the phase equals the
       model's 24-bit value, which stays within 2^16 of a 16-bit base.
   * - the burst's beat count
     - bcr_tr_interp, TR_LEN_W
     - ``beats8``

The checkers test the bounds of C, E and the window sums at elaboration
(``$error``), so every build of the testbenches checks them at its own LANES
and D. Three sums are not accumulators. The tone history holds running sums
of the fields that wrap by design modulo 2^TR_TSUM_W, and only the
differences of two entries are used. The running peak is a maximum of P,
whose range ``a_fits`` of bcr_tr_detect_square checks in simulation. The
tone unit's per-beat sums are formed anew for every beat in carry-save rows
wider than the fields, which its elaboration check requires. None of the
three is proved.

The bounded tree tasks (``energy8``, ``corr8``) check one candidate, whose
index is the free start value of a register without reset, so the proof
covers every candidate. A clocked
assertion is checked one step after the values it samples, so each bound is
the trees' latency plus two. The candidate is picked by comparing the index
with each constant. An index by the free value into the unpacked arrays
failed in the proof where every constant index passed, and an ``anyconst``
variable was read as a constant, which left the check empty until a fault
planted in the checker showed it.

``corr8``, which checks ``a_corr_re`` and ``a_corr_im`` at the outputs, had
not finished after 30 minutes, nor after 10 minutes with candidates 0 and
SPB - 1 fixed; in prove mode with abc pdr it was still timing out in frame 3
after 40 minutes, and smtbmc bitwuzla had not passed step 3 after 10
minutes. The carry-save tree alone is hard in that form: one tree of 8 rows
of 17 bits against a plain sum, with its registers cut, took 159 s in ABC's
``iprove``, and the unit with its trees replaced by plain sums had not
finished after 9 minutes. ``corr8_lemmas`` instead proves local lemmas, in
prove mode, on every tree of every candidate, with ``bcr_tr_rows_sva`` bound
into bcr_tr_detect_corr and ``bcr_tr_sum_sva`` into each bcr_tr_detect_sum
(``formal/tr_headroom/lemma_check.sv``); both read the rows of the unit by
name. SAT sweeping (``fraig``) proves each combinational lemma on its own
before PDR takes the rest; with smtbmc yices the row lemmas of one
candidate took seconds, but all the lemmas of the 16 candidates together had
not finished after 11 minutes. For a tree of candidate c and one part, with t_k its exact term k
(keep, form and sign free), n_k the term's sign bit and W = TR_C_W:

1. ``a_rows_re``, ``a_rows_im``: row k - 1 + n_k = t_k modulo 2^W, for k = 1
   to D - 1, and ``a_rows_ones``: row D - 1 is the ones input.
2. ``a_sum_group``: the three rows of each group of a level's input and the
   sum and carry rows they give have the same sum modulo 2^W, and
   ``a_sum_rest``: each row left over is passed on unchanged. The groups
   and the rows left over take each input row once and give each row of the
   level once (the checker's elaboration test of the counts), so each level
   keeps the sum of its input rows modulo 2^W.
3. ``a_sum_in``, ``a_sum_link``: level 0 is the input rows, each level's
   input is the rows of the level before, and the input of the level after
   the register is the rows of level LEVELS_A a cycle earlier.
   ``a_sum_out``: o_sum is the sum of the last level's two rows a cycle
   earlier.
4. ``a_rows_range``: each t_k lies within -2^TR_Z_W and 2^TR_Z_W.

By 2 and 3, C at cycle t + 2 is the sum of the tree's input rows at cycle t
modulo 2^W; by 1 that is the sum of t_k - n_k over the D - 1 terms plus the
ones input, which is the sum of the t_k where the ones row counts the
negated terms (``a_corr_ones``, checked in simulation). By 4 that sum lies
within (D - 1) 2^TR_Z_W < 2^(W - 1), the bound that ``bcr_tr_corr_sva``
tests at elaboration, so the signed W-bit C equals it: neither part wraps.
The combination is by hand, and the lemma checkers are bound only in the
proof; the detector testbench checks the result itself
(``a_corr_re``, ``a_corr_im``).

The window tasks cut ``hi_1_r`` and ``lo_1_r``, the two history entries of a
window, to free values whose difference modulo 2^TR_TSUM_W is a free exact
sum. Each exact sum is bounded by 2 TR_H_MAX + 1 beats at the field's port
width, unsigned for the four power fields and signed for the others. The
proof covers the window's difference, the carry-select subtraction and A.
The history's addressing and the tone values themselves are checked in
simulation, where ``bcr_tr_window_shadow`` keeps every beat's tone and sums
the slots that the engine reads.

Drift
~~~~~

``formal/tr_drift`` reads bcr_tr_timing with the tone sums, both CORDICs and
the gain replaced by free stand-ins. The tasks ``drift8`` and ``bmc8`` take
the whole unit and are in neither set, because neither finished: ``drift8``
(abc pdr) had not converged after 15 minutes, and ``bmc8`` (abc bmc3,
depth 50) had reached step 44 after 17 minutes. The first phase entry leaves
the engine about 45 cycles after reset at these sizes.

The limiter tasks ``limit8`` and ``limit64`` prove the drift limit by
induction on the limiter alone. After flattening, the script cuts the rule
stage's input registers (the strong and weak tests, pt, p1 and pref) and the
engine's read-stage control word (``rd_valid_r``, ``rd_ctl_r``) to free
values, so every phase, every outcome of the phase rule and every order of
first, later and not-found beats reaches the limiter. The control words
still pass the unit's own pipeline to the rule stage and to the push. Three
things are assumed: after reset the rule stage sees a burst's first beat
before any other (``a_first_beat`` in simulation), p1 has 15 bits as the
rule stage forms it, and the phase queue is read before it overflows, as
the interpolator does. ``bcr_tr_limit_sva`` holds the unit's phase, base
and flag equal to its model of the interface specification's rule, unwrap
and limit. The proof thus shows that every phase entry pushed carries the
drift and flag of the specification, that the drift lies within 2^16, and
that the phase never wraps in its TR_PHI_W bits. The lemmas ``a_count`` and
``a_slots`` of the check keep every entry in the phase queue within the
limit, so ``a_drift`` holds at the unit's output.

The proof leaves out how the phases, the tests and the control words are
formed. The timing unit's testbench compares every phase entry with the
model, and its drift_1 test reaches the limit both ways. A cover task for
the limiter (``limit_cover8``) is in neither set, because the first entry
reaches the queue output after about 24 steps and the run had reached only
step 8 after 80 seconds.

Planted faults in the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each property was shown to fail on a fault planted in a copy of the sources
under ``build/`` (for corr8_lemmas, a copy outside the repository, run
alone with ``sby``; of its lemmas, ``a_sum_in`` and ``a_rows_range`` were
not given a fault of their own):

.. list-table::
   :header-rows: 1

   * - task
     - fault
     - failed assertion
   * - grants8_ci
     - overlap refused at a gap of exactly TR_SPAN_GAP beats
     - ``a_events``
   * - grants8_ci
     - queue count complemented
     - ``a_win_start``, ``a_win``
   * - grants8_ci
     - the second grant's sequence number skipped
     - ``a_win``
   * - grants8_ci
     - the beat register keeps the data without ``tvalid``
     - ``a_beat``, ``a_track_beat``
   * - line8_ci
     - bit 0 of every delayed beat cleared
     - ``a_dl_beat``
   * - identity
     - TR_SPAN_AFTER one less in the split form of LB
     - ``a_last``
   * - bmc8_ci
     - a burst started one beat before ``first_out``
     - ``a_desc_pop``
   * - bmc8_ci
     - a full last beat given LANES - 1 lanes
     - ``a_side``
   * - bmc8_ci
     - the end record's sequence number taken from the source
     - ``a_side``
   * - bmc8_ci
     - the interpolator's output one cycle early
     - ``a_valid``
   * - bmc8_ci
     - every beat sent with all lanes
     - ``a_tdata``
   * - bmc8_ci
     - no start record on a one-beat burst
     - ``a_srec``
   * - beats8
     - a beat skipped when 5,000 are left, which bmc8_ci passes
     - ``a_lemma_left``
   * - count8
     - ``o_g_tready`` without the count's check, whose base case passes
     - ``a_ready_room`` (induction step)
   * - count8
     - a window handed over with an empty queue
     - ``a_pop_held``
   * - limit8
     - the lower drift limit at two symbols below the base
     - ``a_phase_exact`` (induction step)
   * - limit8
     - the drift-limit flag kept at a burst's first beat
     - ``a_phase_exact`` (induction step)
   * - limit8
     - a negative phase step zero-extended in the unwrap
     - ``a_phase_exact`` (induction step)
   * - window8
     - the carry-select difference taking the upper half of the wrong borrow
     - ``a_window``
   * - energy8
     - the first level's sums one bit short
     - ``a_energy``
   * - corr8
     - the terms one bit short, found in 38 seconds although the task without
       the fault does not finish
     - ``a_corr_re``
   * - corr8_lemmas
     - the terms one bit short (216 s)
     - ``a_rows_im``
   * - corr8_lemmas
     - the carry rows of each carry-save level not shifted (211 s)
     - ``a_sum_group`` at levels 1 to 3
   * - corr8_lemmas
     - the row left over at the third level replaced by zero (191 s)
     - ``a_sum_rest``
   * - corr8_lemmas
     - the final add a subtraction (226 s)
     - ``a_sum_out``
   * - corr8_lemmas
     - bit 0 of the first row cleared in the register after level 0 (237 s)
     - ``a_sum_link``
   * - corr8_lemmas
     - candidate 3's real ones row one more than the input (220 s)
     - ``a_rows_ones``

In simulation, faults in copies were caught by the bound checkers as well as
by the testbenches: a drift limit of two symbols (``a_drift``, drift_1), all
lanes sent (``bcr_tr_egress_sva``, framing), bit 0 of the delayed beat
cleared (``a_dl_beat``, random_1 of the ingress) and the end record's
sequence number (``a_side``, spec_1), each in the 16-lane build.

Planted faults
--------------

Rows m51 to m66 of the mutant table (``dv/mutants/table.rst``) are
deliberate test bugs over the Bursa-TR units. Rows m51 to m58 were drawn over
the ingress, interpolator, egress and register units with
``dv/mutants/draw.sh bursa-tr-1 8 dv/mutants/table.csv 'bcr_tr_(ingress|interp|egress|regs) '``,
and rows m59 to m66 over the detector and the timing unit with the seed
``bursa-tr-2`` and the pattern ``'bcr_tr_(detect|timing) '``, once their
sources had been unchanged for 15 minutes. Half of each draw is in control
lines. No row fell on the egress. Each row names a 16-lane test of its
unit's own folder, chosen before the run, and the rows were run in the
simulator with ``dv/mutants/run.py``.

.. list-table::
   :header-rows: 1

   * - rows
     - unit
     - result
   * - m51
     - bcr_tr_ingress
     - killed (full)
   * - m52
     - bcr_tr_interp
     - survived, marked equivalent
   * - m53, m54, m58
     - bcr_tr_regs
     - killed (registers, errors)
   * - m55, m56, m57
     - bcr_tr_interp
     - killed (sweep_1)
   * - m59 to m63, m66
     - bcr_tr_timing
     - killed (cases_1)
   * - m64, m65
     - bcr_tr_detect
     - killed (random_1)

Every kill is a testbench check that printed its FAIL line. Row m52 changes
the first shifter level's bound so that it also reads window entries at or
past TR_WINDOW. Such a first-level position reaches the second level only
for a shift above TR_SHIFT_MAX, which the interface excludes and the unit's
``a_shift_range`` checks, so no test can kill it. The equivalence was shown
by this reasoning and was not proved with eqy or mcy. The Bursa-TR units are
not in ``JOINED`` of ``dv/mutants/run.py``, so ``make mutants`` runs these
rows only when they are named.

Chain of the three blocks
-------------------------

The chain testbench of Bursa-EQ and Bursa-CR takes Bursa-TR at its head when
it is built with ``+define+BCR_CHAIN_TR``. Bursa-TR's input stream and grants
come from the vectors, its output ports drive Bursa-EQ's input ports directly,
and the three blocks share one clock and one reset, which Bursa-TR's stimulus
holds for the first four cycles. Bursa-TR's part of the testbench
(``dv/chain3/tb_tr_stage.sv``) checks in every cycle what the Bursa-TR
top-level testbench checks: the output beat or the idle output (``tdata``,
``tuser``, ``tlast``), both records, ``o_g_tready``, ``o_irq`` where the
model gives a level, and every APB response. Bursa-EQ's and Bursa-CR's
outputs and APB responses are compared as in the chain of those two blocks
(Bursa-EQ verification, Chain).

.. list-table::
   :header-rows: 1

   * - test
     - build
     - bursts
     - listed in
     - run by
   * - ``chain3``
     - 16 lanes, TR_W_MAX 32, TR_D 32
     - 4
     - ``dv/chain3/tests.txt``
     - ``make test``
   * - ``chain3_prod``
     - production
     - 8
     - ``dv/chain3_prod/long.txt``
     - ``make chain-prod``, outside CI

The generator ``dv/chain3/chain3gen.py`` draws one burst after another
through the Bursa-TR channel generator: root-raised-cosine pulses of
roll-off 0.2 at two samples per symbol, Bursa-EQ's fiber and receiver front
end with a draw of its own per burst, an offset in its own part of +-3 GHz,
100 kHz linewidth, the nominal level and 12 dB SNR, with no sampling clock
offset. Each burst arrives at a random time within 15 symbols of its
granted time, with W = 16. The burst's symbols are laid out as the three
specifications need them.

.. list-table::
   :header-rows: 1

   * - symbols
     - content
   * - 0 to D-1
     - Bursa-TR's pattern, which is the head of the training
   * - 0 to 511
     - Bursa-EQ's training (T = 512) on both polarizations
   * - 512 to 575
     - Bursa-CR's sync word on both polarizations (S = 8)
   * - 576 on
     - 384 to 1,023 random QPSK symbols, and four more past the granted
       length, so that the interpolator's last taps see signal

Bursa-TR's port writes the pattern buffer and PAT_COMMIT, then reads back
ID, PARAMS, the pattern, THR, LEVEL and SMOOTH, which keep their reset
values. Its counters and STATUS are read after the last burst. Bursa-EQ and
Bursa-CR are set up as in the two-block chain. Grants are spaced so that
both later blocks find their engines idle, so every burst is solved and
estimated.

The three models are chained. Bursa-TR's cycle model gives its output beats
and records. Those beats, cycle for cycle, are the input of Bursa-EQ's cycle
model, whose output beats are the input of Bursa-CR's model. The estimate
error and the symbol errors are scored as in the two-block chain and have no
pass rule. The figures below were measured with seed 1 and are printed in
the test log as FIGURE lines.

.. list-table::
   :header-rows: 1

   * - figure
     - ``chain3`` (``make test``)
     - ``chain3_prod`` (``make chain-prod``)
   * - Bursa-CR estimate error, RMS
     - 1.783 MHz over 4 bursts
     - 1.952 MHz over 8 bursts
   * - largest estimate error of one burst
     - 3.045 MHz
     - 3.395 MHz
   * - symbol errors after the sync word
     - 6 of 6,106
     - 5 of 11,042
   * - every burst found at the true first symbol (model)
     - 4 of 4
     - 8 of 8
   * - compare checks, all passed
     - 15,330
     - 11,264

The 16-lane test takes about 22 s of processor time in the team simulator
under ``make test``. Verilator's 16-lane build of the three blocks took 17
minutes and 1.2 GB on two cores of a loaded machine (``tools/run_tests.py
--sim verilator chain3``, as ``make test-verilator`` runs it), so CI runs this
test in the team simulator only and ``make test-verilator`` runs it in
Verilator, where it gives the same figures. ``make chain-prod`` built and ran
the production test in 63 s of wall time on two cores, with a peak of 0.63 GB
under an address-space limit of 10 GB.

The chain holds Bursa-CR's ``i_m_tready`` high, writes no IRQ_EN and sends no
refused grant, gap or reset within the traffic, so these are left to the
blocks' own tests. Each build runs one seed at one SNR, so the figures are a
check of the chain's function, not of the accuracy targets.

Targets
-------

The targets of the Bursa-TR interface specification (Targets) are measured
at the ports of ``bcr_tr_top`` by the tests in ``dv/tr/targets``. Each test
replays vectors of the reference model through the top-level testbench of
``dv/tr/top``, which compares every port with the model in every cycle, and
``tb_tr_port_log`` is bound into that testbench to log the output beats, both
records, the grants taken and every cycle without an input beat. The vectors
and each window's channel truth are written by ``trtargets.py``, which builds
its scenarios from the model's channel, cycle model and double-precision
model. The post command ``trmeasure.py`` pairs each burst at the port with its
window, checks its output cycles, start record and drift against the model,
and measures the figure from the logged ports alone. A test of
``tests.txt`` fails when its figure misses. The long parts only write theirs,
and ``dv/tr/targets/trsum.py`` adds them up for ``make tr-targets``, which runs
them on the production build in the team simulator and fails on a part that
is missing, failed or cannot be read.

The figures are taken as follows.

* The timing error of a burst is ``m0 + Phi_B 2^-16`` minus the true time of
  its first symbol, with m0 and Phi_B recovered from the start record's
  ``offset`` and ``phase``. A burst has the exact start symbol when it is
  found and the error is below half a symbol.
* The latency of output symbol k is the cycle of its output beat minus the
  cycle of the input beat that holds sample
  ``floor(2 m0 + 2k + 2 Phi_(B+j))``. Phi_(B+j) is taken from the model,
  which equals the port's phase at the first beat and its drift at the last.
* The output level of a burst is ``20 log10(rms / LEVEL)``, with the rms
  taken over its L symbols and the four real parts of each.
* The timing error std of a point is compared with that of ``trfloat.py``
  run on the same quantized samples, over the bursts that both time to the
  exact start symbol. A point fails when only one of them times a burst.
* The end-to-end loss of a burst is the output SNR of Bursa-EQ's
  double-precision model on the burst's ideally timed symbols minus its
  output SNR on the L symbols that leave the port. The model is that of
  Bursa-EQ's accuracy tests (``dv/eq/model/eqfloat.py``) with T = 256,
  M = 16, 7 taps, AMP 128 and a lambda of 4,096, and the output SNR is taken
  as there, over the symbols after the training, with the true carrier phase
  removed and a complex gain fitted per polarization. A point's figure is
  the mean loss over its bursts, and it must lie within +-0.5 dB.

Bursts come from the model's channel with its random fiber, front end and
carrier draws, so dispersion is uniform over 0 to 340 ps/nm and DGD over 0 to
15 ps except where a DGD is named.

.. list-table::
   :header-rows: 1

   * - target
     - test
     - stimulus
     - figure
   * - throughput
     - ``tr/targets/l16/throughput_closest`` (``make test``), and
       ``throughput_closest`` of ``tr/targets``, ``tr/targets/w32`` and
       ``tr/targets/d32`` (``make tr-targets``)
     - 24 grants (40 in the production build), W from 1 to TR_W_MAX, L from
       D to D + 3 LANES - 1, each span TR_SPAN_GAP beats after the last one,
       an input beat in every cycle
     - in all four builds every grant taken and served, every burst's beats
       in consecutive cycles, at least 3 idle output beats between bursts
   * - latency
     - ``tr/targets/latency`` (``make test``)
     - 4 bursts, W = 128, D = 128, H = 8, L from 512 to 1,535, 16 dB,
       clock offset up to 40 ppm
     - 5,263 symbols, 56 to 57 cycles, limit 64
   * - level
     - ``tr/targets/level`` (``make test``)
     - 6 bursts at -12 and 0 dB in turn, 20 dB, L = 640, LEVEL 128
     - worst 0.19 dB, limit 0.5 dB
   * - level
     - ``level_sweep_128``, ``level_sweep_200`` (``make tr-targets``)
     - 40 bursts each, input levels uniform over -12 to 0 dB, LEVEL 128 and
       200
     - worst 0.17 dB and 0.18 dB
   * - detection
     - ``detect_1`` to ``detect_10`` (``make tr-targets``)
     - 100 bursts at 6 dB and 100 noise windows a part, W = 128, L = 256,
       arrival uniform over +-128 symbols, levels uniform over -12 to 0 dB
     - 1,000 of 1,000 bursts found with the exact start symbol (target
       999), 0 of 1,000 noise windows found (target at most 1)
   * - timing accuracy
     - ``acc_snr8_1`` to ``acc_snr16_2`` (``make tr-targets``)
     - 100 bursts a part, W = 64, L = 384, levels uniform over -12 to 0 dB
     - in the table below
   * - end to end
     - ``e2e_snr12_1`` to ``e2e_ppm20_snr16_2`` (``make tr-targets``)
     - 100 bursts a part, W = 64, levels uniform over -12 to 0 dB, L = 2,304
       (T + 2,048) without a clock offset, or 200 beats (12,800 symbols) at
       20 ppm
     - in the end-to-end table below
   * - end to end
     - ``tr/targets/endtoend_short`` (``make test``, team simulator only)
     - 8 bursts at 12 dB, L = 2,304
     - loss judged alone against 0.5 dB

The timing accuracy of ``make tr-targets``, with the error std against DGD at
12 dB as a report without a limit (``acc_dgd0_1`` to ``acc_dgd15_2``):

.. list-table::
   :header-rows: 1

   * - point
     - bursts timed
     - RTL std (symbol)
     - model std
     - ratio (limit 0.9 to 1.1)
     - RTL mean (limit 0.02)
   * - 8 dB
     - 199 of 200
     - 0.0547
     - 0.0550
     - 0.994
     - +0.0018
   * - 12 dB
     - 200
     - 0.0479
     - 0.0481
     - 0.996
     - +0.0002
   * - 16 dB
     - 200
     - 0.0440
     - 0.0439
     - 1.003
     - +0.0003
   * - 12 dB, DGD 0 ps
     - 200
     - 0.0466
     - 0.0466
     -
     - -0.0009
   * - 12 dB, DGD 5 ps
     - 200
     - 0.0471
     - 0.0471
     -
     - -0.0096
   * - 12 dB, DGD 10 ps
     - 200
     - 0.0564
     - 0.0573
     -
     - -0.0001
   * - 12 dB, DGD 15 ps
     - 200
     - 0.0445
     - 0.0448
     -
     - +0.0040

Every target was met in the runs above: the tests of ``tr/targets`` in both
simulators (``endtoend_short`` in the team simulator only), and ``make
tr-targets`` in one run with two jobs from a clean clone of the release
(the detector pipeline of TR_DET_PIPE = 14), which gave the figures above. One burst
at 8 dB (``acc_snr8_2``, seq 22, at -11.9 dB with 10.8 ps of DGD) was found
by neither the RTL, the bit-accurate model nor the double model, so it has no
timing error and is left out of that point. It is a detection miss at 8 dB on
the random channel, of a kind that none of the 1,000 bursts of the detection
target showed at 6 dB.

Each burst of the end-to-end parts carries Bursa-EQ's training of T = 256
symbols, whose first 128 symbols are Bursa-TR's pattern, and random QPSK
symbols after it. The bursts arrive at uniform times within the search window
(W = 64) on the random channel of the accuracy parts. At 20 ppm the clock
offset is +20 ppm in the even bursts of a part and -20 ppm in the odd ones,
and a burst is 200 beats of the production build (64 lanes, 12,800 symbols),
over which the sampling phase moves by 0.256 symbol.

The ideally timed symbols of a burst are taken from the waveform at the ADC
before quantization, which holds the same signal, noise, laser phase noise
and front end as the samples that the block receives. The waveform is
resampled at the instants at which the sent symbols are centred, sample
``2 (s + k / (1 + 10^-6 ppm))`` for symbol k of a burst whose first symbol is
centred at symbol time s, by a windowed sinc of 32 taps (Kaiser, beta 8). It
is then divided by the burst's true level and rounded and clipped to 10 bits
(``treq.py``). Ideal timing thus knows the start, the phase and the clock
offset exactly and resamples without loss, and the loss holds the ADC's
rounding at the burst's level and the block's timing estimates, 8-tap
interpolator, gain and output rounding.
The skew of Q in the front end belongs to the channel that Bursa-EQ
equalizes, so it is in both. On a noiseless burst the resampled symbols differ
from symbols synthesized directly at the same instants by 65 dB below the
signal.

The end-to-end figures of ``make tr-targets``:

.. list-table::
   :header-rows: 1

   * - point
     - bursts, at the exact start symbol
     - output SNR, ideal timing (dB)
     - output SNR, RTL (dB)
     - loss (dB, limit +-0.5)
     - loss of single bursts (dB)
   * - 12 dB
     - 200, 200
     - 10.809
     - 10.797
     - +0.012
     - -0.274 to +0.356
   * - 16 dB
     - 200, 200
     - 14.323
     - 14.338
     - -0.015
     - -0.812 to +0.939
   * - 12 dB, 20 ppm
     - 200, 200
     - 10.791
     - 10.774
     - +0.018
     - -0.299 to +0.617
   * - 16 dB, 20 ppm
     - 200, 200
     - 14.374
     - 14.370
     - +0.004
     - -0.706 to +0.919

``endtoend_short`` gives -0.014 dB over its 8 bursts. Single bursts differ by
up to 0.94 dB either way. Of the five largest differences in
``e2e_snr16_2``, three are bursts whose coarse offset from the training leaves
about a third of a turn over the payload in both paths, so that a small change
in the input moves the output SNR by tenths of a dB. The mean is the figure.

The limit was shown to fail in copies of the scripts under the build folder.
With every output symbol at the port replaced by the mean of itself and the
next one, half a symbol late, the 12 dB point lost 4.68 dB and
``endtoend_short`` failed at +4.64 dB. With the ideally timed symbols of
``e2e_snr12_1`` taken a quarter symbol late, that part gave -1.18 dB and the
12 dB point -0.59 dB, and both failed. A two-tap mean of 0.75 and 0.25, a
quarter symbol late, cost only 0.20 dB on ``e2e_snr12_1`` and 0.37 dB on
``e2e_snr16_2``, because the equalizer undoes most of a linear filter. In a
run outside the tests, a timing error of 1/8, 1/4 and 1/2 symbol on the
ideally timed symbols of 20 bursts at 12 dB cost 0.34, 1.19 and 2.34 dB, so
the limit catches a constant timing error from about 0.15 symbol.

``make tr-targets`` took 19.5 minutes with two jobs in its last run, from a
clean clone of the release, and 1,537 s of CPU time as the test runner counts
it: 17 s to 32 s a detection part, 18 s to 23 s an accuracy part, 63 s to
73 s an end-to-end part of 2,304-symbol bursts and 171 s to 182 s one of
200-beat bursts. An earlier run on a more loaded machine took 32 minutes and
2,349 s. ``endtoend_short`` took 12 s and 21 s
of CPU time in two runs. The production build of the testbench took 16 minutes to build in
Verilator on one core, so ``make test`` runs ``latency``, ``level`` and
``endtoend_short`` in the team simulator only and leaves their Verilator runs
to ``make test-verilator``.
