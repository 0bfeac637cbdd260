=============================
Ormoc-MLSE verification
=============================

.. sectnum::
   :depth: 2

Design
======

Every unit is verified by its own directed SystemVerilog testbench, which
compares the RTL bit for bit with the transaction-level reference model, and
the chain is verified by the top-level test. Each testbench runs in the
simulator with assertions on and in Verilator. The concurrent assertions at
the end of each module check handshakes, queues and invariants in every run.
Formal proofs at small sizes, one-line mutants and line and branch coverage
measure how much of the design the tests and assertions actually check.

The following table gives the make targets of this work, which are defined
in ``mk/qa.mk``.

=======================  ===========================================================
Target                   Work
=======================  ===========================================================
``make formal``          Every proof, then every proof again with its planted fault
``make formal-ci``       The proofs and planted faults of CI (section Formal proofs)
``make mutants``         Every mutant of ``dv/mutants.tsv`` on a copy of the tree
``make mutants-ci``      The mutants recorded as killed or equivalent
``make coverage``        Line, branch and cover-point coverage of the whole test set
``make coverage-ci``     The same for the unit tests of the reduced build (CI)
``make check-qa-tools``  Presence of the proof and coverage tools
=======================  ===========================================================

All of them write below ``$(BUILD)`` only and need the tools of the README
(SymbiYosys with Yosys and its ``read_slang`` front end, eqy, Verilator 5.052
and the simulator). CI runs ``make mutants-ci`` with ``MUTANT_TIMEOUT`` of
1,800 s, ``make formal-ci`` with ``FORMAL_TIMEOUT`` of 3,600 s and
``make coverage-ci`` (section Coverage). It leaves out ``make coverage`` on
the whole test set, the full ``make formal``, whose 30 other window jobs take most of its time, and
``make mutants``, whose extra rows can't fail.

Testbench files
---------------

Each generator in ``dv/model/`` writes the stimulus and expected files of its
testbench, one value a token. Values are decimal, except wide words such as
AXI4-Stream data, which are hex. The position tag of a beat is written as one
tag word, the packed ``orm_tag_t`` in hex with ``pre`` as its most
significant bit and ``hist[0][0]`` in its two least significant bits. Its
width is that of the build, 39 bits at full size and 41 bits in the reduced
build. The function ``word`` of ``dv/model/ormoc/tag.py`` writes every tag
word, and the task ``tb_read_tag`` of ``dv/tb_common/orm_tb_common_pkg.sv``
reads it. The same package holds the file, range and failure tasks of every
testbench. It also counts the mismatches and reports each with its position,
and a test fails when any was found.

Test plan
=========

The following table lists the cover points of the test plan and the test or
assertion that reaches each one. A test named here runs at both builds
unless the name gives the build.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Cover point
     - Reached by
     - Observed by
   * - Input beat every clock, indefinitely
     - ``bcjr_*``, ``llr_*``, ``top_clean_*``
     - Bit-exact compare with the model
   * - Input bubbles
     - ``bcjr_*_gaps``, ``cfo_*_gaps_*``, ``meq_fir_gaps_*``, ``top_bubbles_*``
     - Bit-exact compare with the model
   * - TREADY held low past the FIFO depth
     - ``llr_*_stall``, ``top_tready_*``
     - Later segments bit-exact
   * - Reset under traffic
     - ``top_reset_*``, ``cpr_reset_*``
     - Bit-exact compare after the reset
   * - Reset with a commit pending and during acquisition
     - ``top_reset_commit_reduced``, ``top_reset_acq_reduced``
     - Bit-exact compare, shadow and ``COMMIT`` reads, an access on the
       first clock after the reset
   * - Reset after a superframe start, with the input idle
     - ``top_epoch_reduced``
     - ``COMMIT`` reads before and after the reset
   * - State metrics wrap modulo 2^12
     - ``bcjr_*``
     - ``cp_metric_wrap`` in ``orm_bcjr_rec``
   * - Candidate sums at the edge of the window
     - ``bcjr_*_stress``
     - ``ap_candidate_spread``, ``ap_modulo_exact``
   * - Every engine free before its turn
     - ``bcjr_*``
     - ``ap_engine_free``
   * - Lock, loss of frame and relock
     - ``frm_*_lock``, ``frm_*_lof``, ``frm_*_pilot``, ``top_lof_*``
     - ``ap_lock_needs_matches``, ``ap_third_miss_drops``, model compare,
       ``CNT_LOF``, ``CNT_MISSED`` and ``CNT_RELOCK``
   * - Every framer stop marked once, apart from any beat
     - ``frm_*_offsets``, ``frm_*_lof``, ``frm_*_pilot``
     - ``o_stream_end`` against the model, ``ap_stream_end_state``,
       ``ap_stream_end_no_beat``
   * - Preamble corrupted by noise bursts in flywheel
     - ``top_flywheel_*``
     - Bit-exact compare, ``CNT_MISSED``, lock kept
   * - Offset at +400 MHz and -400 MHz
     - ``top_offset_pos_*``, ``top_offset_neg_*``
     - Bit-exact compare, coarse estimate and residual offset in the model
   * - Pi/2 phase step, also just before a pilot run
     - ``cpr_step_*``, ``top_step_reduced``, ``top_slip_pilot_reduced``
     - Bit-exact compare, errors against the run without the step,
       ``CNT_SLIP``
   * - Blanking and loss of signal
     - ``in_*_blank``, ``in_*_los``
     - Bit-exact compare with the model
   * - Touched unit at every clock of an acquisition pass
     - ``tap_stop_*``
     - Swaps, events and levels against the model, ``ap_done_in_run``
   * - Target taps rewritten under traffic
     - ``cpr_target_*``, ``top_commit_*``
     - Bit-exact compare per segment
   * - Commit in verify and in hunt
     - ``csr_*``, ``top_commit_*``
     - ``ap_commit_at_boundary``, ``ap_cfg_only_on_commit``
   * - Clean run at the reset values, acceleration 0.85 and 0.9
     - ``top_run_85_reduced``, ``top_run_90_reduced``, ``top_run_long_*``
     - Bit-exact compare, ``CNT_SLIP``, ``CNT_LOF``, ``CNT_RETRAIN``,
       ``CNT_DIVERGE`` and ``STATUS`` reads, no slip, loss of frame or
       retrain in the model
   * - Pilot check at the lowest operating Es/N0
     - ``top_pilot_low_85_reduced``, ``top_pilot_low_90_reduced``
     - No pilot-check loss of frame in the model, the same reads
   * - Pilot checks ending the frame after a wrong alignment, a buried
       signal and a lost carrier
     - ``top_lof_mid_reduced``, ``top_pilot_los_reduced``,
       ``top_pilot_carrier_reduced``
     - Loss of frame in the model within four times the mean run time that
       the framing specification gives for the measured failure rate, and
       14 segments, ``CNT_LOF``, relock, bit-exact compare. The lost carrier
       fails this, because the pilot checks do not see the 600 MHz step
       (at most 4 failed in a row), and is a known failure
   * - Superframe cut by a loss of frame
     - ``top_lof_mid_reduced``, ``csr_*``
     - Snapshot of the cut superframe against the model
   * - Input gap longer than ``IDLE_END`` in tracking
     - ``top_gap_reduced``, ``tap_gap_*``
     - Bit-exact compare, lock kept, ``STATUS``; at the unit, updates of the
       drained reports waiting and swaps against the model
   * - Stream stopped in verify, then found again in tag order
     - ``top_verify_stop_reduced``
     - Bit-exact compare, two framer streams and one lock in the model
   * - Commit of a new target or tap count under traffic
     - ``top_tgt_mode_*``, ``top_tgt_rewrite_*``, ``tap_target_*``
     - Retrain in the commit's superframe when the unit tracks there, and no
       valid segment of that superframe before the next acquired swap in the
       model, bit-exact compare; at the unit, the swap at segment 0 of the
       new epoch and the retrain level against the model
   * - Acquisition judged on the pilots at the lowest operating Es/N0 and
       on a noiseless channel, and a failed check
     - ``tap_low_*``, ``tap_fail_*``
     - Swaps, events and levels against the model, no failed check in
       ``tap_low_*``
   * - Tracking toward the monic target in force, 2-tap and weak leading tap
     - ``tap_monic_*``, ``tgt_*``
     - Swaps against the model, ``o_trk_bank`` on every clock
   * - Acquisition in fixed target mode toward ``tgt_h`` made monic, at
       three and two taps with ``train_h`` left at another shape, and a
       commit of new fixed taps in tracking that retrains toward them
     - ``tap_fixed_*``, ``tap_refix_*``
     - Swaps, events and levels against the model, the pass MSEs of every
       acquisition against complex arithmetic toward the fixed target, no
       failed check or divergence
   * - Carrier stream ended by the framer's mark, the next detection in tag
       order, a beat on the clock after the mark and a mark after an idle end;
       a preamble with ``tag.emit`` clear that continues its stream
     - ``cpr_marks_*``, ``cpr_marks_plain_*``, ``cpr_n0_*``
     - Bit-exact compare, three streams and one stream in the model
   * - Carrier input resuming inside a segment or a preamble after a gap
       longer than a drain, and inside a segment after a reset of the unit
       alone
     - ``cpr_orphan_*``, ``cpr_orphanreset_*``, ``cpr_orphanpre_*``
     - Bit-exact compare, the report of the segment that ends in orphans,
       the boundary of a preamble cut by the drain
   * - Clean carrier at the lowest operating Es/N0, 100 kHz, reset settings
     - ``cpr_clean_*``
     - Bit-exact compare, no slip and no run of ``lof_pilot_run`` failed
       checks in the model
   * - Quarter-turn step inside a segment and just before a pilot run
     - ``cpr_pistep_*``
     - Bit-exact compare, one slip at each stepped segment and none
       elsewhere, every other segment within 30 degrees of the channel phase
   * - Pilot check against wrong pilots and a lost signal at the unit
     - ``cpr_loss_*``
     - Bit-exact compare, no run of ``lof_pilot_run`` failed checks before
       the losses, one within four times that many segments of the wrong
       pilots, and one at exactly the ``lof_pilot_run``-th valid check of the
       lost signal
   * - Coarse estimate and fine loop at +400 MHz and -400 MHz at the lowest
       operating Es/N0, reset gains
     - ``cfo_edge_*``
     - Bit-exact compare, estimate within 5 MHz, offset within 0.1 MHz one
       superframe after the estimate applies, with the drifts of an exact
       carrier unit

Only ``cp_metric_wrap`` is a cover property. The other points are reached by
construction of the named test, and ``make coverage`` does not count them.

Formal proofs
=============

Each proof is a SymbiYosys job in ``formal/``, with a small wrapper module
that drives the unit from free inputs, constrains them to legal use and holds
the assertions. Yosys reads only immediate assertions, so each wrapper states
its property in that form. The same property is a concurrent assertion in the
RTL, which every simulation of the unit checks. The following table gives
each property, the model it is proved on, its depth and its result.

.. list-table::
   :header-rows: 1
   :widths: 22 30 16 12 20

   * - Property
     - Model
     - Engine and depth
     - Result
     - Assertions in the RTL
   * - Every segment is dispatched to exactly one free engine, no segment is
       dropped, and segments leave once and in order, RUN_LAST + 3 clocks
       after their last beat at the dispatcher
     - ``orm_bcjr_dispatch`` and ``orm_bcjr_collect`` at full size (10
       engines, 12 beats a segment). Each engine is abstracted as a fixed
       delay of RUN_LAST (105) clocks from its last input beat to its done
       pulse and holds one segment at a time.
     - k-induction, depth 2 (unbounded)
     - proved
     - ``ap_engine_free``, ``ap_done_one_hot``, ``ap_done_idle``,
       ``ap_leaves_in_order``, ``ap_leaves_once``
   * - Valid candidate sums of every state stay within 1,533 of each other,
       below 2^11
     - ``orm_bcjr_acs``, forward and backward, branch metrics free in 0 to
       511 and pilot steps with one allowed level
     - Induction step as a combinational lemma over every input, split into
       32 jobs by direction and result state
     - proved
     - ``ap_candidate_spread``, ``ap_modulo_exact``
   * - The ping-pong queue never loses, duplicates or reorders blocks, and
       its flags match the blocks held
     - ``orm_pp_queue`` with ``WIDTH`` 4 and ``DEPTH`` 3
     - abc pdr (unbounded)
     - proved
     - ``ap_release_in_order``, ``ap_write_free_block``, ``ap_level_count``
   * - Sync enters lock only after the required matched preambles and drops
       it at the third missed preamble or at the failed pilot run limit
     - ``orm_frm_sync`` at the reduced size, all inputs free and the pilot
       run limit held
     - abc pdr (unbounded)
     - proved
     - ``ap_lock_needs_matches``, ``ap_third_miss_drops``,
       ``ap_pilot_run_drops``
   * - The committed set changes only on the clock after a superframe start
       or two clocks after the chain reported empty
     - ``orm_csr``, all inputs free. The job also reads the two RTL
       assertions, which are single expressions.
     - abc pdr (unbounded)
     - proved
     - ``ap_commit_at_boundary``, ``ap_cfg_only_on_commit``

An undecided proof (UNKNOWN, an error or the time-out ``FORMAL_TIMEOUT``)
fails ``make formal``. All 36 jobs passed on this release's sources before
the last change to ``orm_bcjr_pkg``, which added two type declarations and one
parameter that no proved module uses. On the sources of this release, in the run of
``.ci/run`` on an otherwise idle machine with 8 cores, ``make formal-ci``
passed the dispatch (349 s), queue, sync and register proofs and both window
jobs, and every planted fault of section 3.2 gave a counterexample. On an
earlier tree and a machine loaded several times over its cores, the dispatch
proof had run past a ``FORMAL_TIMEOUT`` of 1,800 s, so CI gives it 3,600 s.
The other 30 window jobs were not run on this release.

Proofs in CI
------------

``make formal-ci`` runs the dispatch, queue, sync and register proofs in
full, every planted fault, and two of the 32 window jobs, forward result
state 5 and backward state 9, which carry the planted faults. The other 30
window jobs run only in ``make formal``,
outside CI. Each left-out job differs from a job that CI runs only in its
result state, so a change to the add-compare-select that breaks the window of
another state is caught by ``make formal`` and not by CI. CI starts
``make formal-ci`` with two jobs beside the other checks, because the
dispatch proof alone runs for several minutes on one core.

Reach in simulation
-------------------

Each assertion of the proof table runs in every simulation of its module, and
one named test of each must also reach it. A counter bound into the module
from ``dv/tb_twins/`` counts the clocks on which the antecedent holds (for the
invariants, a clock on which the checked state is not trivial), and the named
test, given the mask ``+twins``, prints each count and fails when one is zero.
The counters are added to the file lists of the named tests in ``mk/qa.mk``,
so both simulators run them. The following table gives the named test and
what is counted.

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - Assertions
     - Named test
     - Counted on
   * - ``ap_engine_free``, ``ap_done_one_hot``, ``ap_done_idle``,
       ``ap_leaves_in_order``, ``ap_leaves_once``
     - ``bcjr_reduced_stress``
     - First beat at the dispatcher, an engine done (twice), last beat at the
       dispatcher, first beat out
   * - ``ap_candidate_spread``, ``ap_modulo_exact``
     - ``bcjr_reduced_stress``
     - A step of a recursion
   * - ``ap_release_in_order``, ``ap_write_free_block``, ``ap_level_count``
     - ``common_pp_queue``
     - A release, a write, a block held
   * - ``ap_lock_needs_matches``, ``ap_third_miss_drops``
     - ``frm_reduced_lof``
     - Lock entered, a third missed preamble in flywheel
   * - ``ap_lock_needs_matches``, ``ap_pilot_run_drops``
     - ``frm_reduced_pilot``
     - Lock entered, the failed pilot run at its limit
   * - ``ap_commit_at_boundary``, ``ap_cfg_only_on_commit``
     - ``csr_reduced``
     - A commit taken, a clock without a commit on which the shadow set
       differs from the committed set

Window of the add-compare-select
--------------------------------

The proof of the modulo window is an induction written out by hand, because
k-induction of the recursion did not finish within 20 minutes. A state is in
the window when every valid metric equals a base plus a group offset plus a
member offset, both offsets in 0 to 511, where a group holds the states that
share their sources in the next step, and the valid set is a product of
allowed high and low digits. The start of a recursion (all metrics zero, one
state valid) is in the window. The lemma proves, for every input in the
window, that the result is in the window again and that the valid candidates
of every state are within 3 x 511 = 1,533 of each other. Because 1,533 is
below 2^11, the modulo compare of the add-compare-select is exact.

Planted faults
--------------

Each proof is run once more on a copy of the sources with one line changed,
as listed in ``formal/faults.tsv``, and ``make formal`` passes only when that
run ends with a counterexample. The following table gives the faults.

=====================  =======================================================
Job                    Planted fault
=====================  =======================================================
``orm_bcjr_dispatch``  A free engine is taken as busy, so its segment is dropped
``orm_bcjr_acs``       Branch metrics are doubled, as with 10-bit metrics
                       (result states 5 forward and 9 backward)
``orm_pp_queue``       The read block does not toggle on release
``orm_frm_sync``       A detection in hunt goes straight to lock
``orm_csr``            A pending commit is taken at once
=====================  =======================================================

Mutants
=======

The table ``dv/mutants.tsv`` holds 30 one-line faults, 15 on control lines
and 15 on datapath lines, drawn with ``shuf`` from the RTL of the units
(packages left out) by ``scripts/mutants.py draw``. These are deliberate test
bugs, and each is applied to a copy of the tree, never to the product. The
random source is a byte stream made from a fixed text, so the draw can be
repeated on the same sources. Each row keeps the old text of its line, and a
run finds the line by that text when the file has changed since the draw.
Each line's fault comes from a fixed list of operators: swap ``==`` and
``!=``, ``<`` and ``<=``, ``>`` and ``>=``, ``+`` and ``-``, ``&&`` and
``||``, ``&`` and ``|``, invert a condition, drop a negation, invert a bit
constant and move a constant by one.

``make mutants`` applies every mutant to its own copy of the tree under
``$(BUILD)/mutants/``, checks that the copy still elaborates in Verilator and
in slang, runs the named reduced-size tests in the simulator and records the
result. A build error or a wall-clock time-out is not a kill, while a failure
of the cycle watchdog of a testbench is. A row whose test is ``eqy`` is
proved instead by its job ``formal/mutants/<id>.eqy``, which compares the
mutated copy (gate) with the unchanged sources (gold). A row whose test is
``sby`` is proved by its job ``formal/mutants/<id>.sby`` and its cone check
``formal/mutants/<id>.cones``, each on the mutated copy and on the sources
(section Proof by invariants). A job that fails or does not finish leaves
its row not proved. ``make mutants`` fails while any
row that was run survives or is not proved, and ``MUTANT_IDS`` selects rows.

Continuous integration runs ``make mutants-ci``, which runs every row
recorded as killed or equivalent and fails where such a row is no longer
killed or no longer proved. Survivors, waived rows and rows not proved can't
fail this check, so it leaves them out, and ``make mutants`` runs them.

A row leaves the table only when its mutant does not build or its line is
gone, and a later draw only adds rows of the same kind with ``--add``. Three
rows index out of range, which slang refuses, so they were removed: m01 (one
more macro row in ``orm_ram_sp``), m19 (a delay stage past the end in
``orm_cfo``) and m32 (``word[32:16]`` in ``orm_csr``). m31 was drawn on a
control line in place of m01, and m32 and then m33 on datapath lines in
place of m19. The following table gives the results.

========  ======  ==========  ======  ==========  ========  =====
Kind      Killed  Equivalent  Waived  Not proved  Survived  Total
========  ======  ==========  ======  ==========  ========  =====
Control   13      1           1       0           0         15
Datapath  11      3           1       0           0         15
Total     24      4           2       0           0         30
========  ======  ==========  ======  ==========  ========  =====

In the run of ``.ci/run`` on this release, ``make mutants-ci`` gave every
recorded result again (24 killed, 4 equivalent, m28 in 156 s). An earlier run
of ``make mutants-ci``, on a machine loaded several times over its cores,
killed the 24 killed rows again with their
named tests, each of which passes in the simulator on the unchanged sources,
and proved m11 and m23 equivalent again. The equivalence job of m28 did not
finish within ``MUTANT_TIMEOUT`` (900 s), which fails the check; it had proved
every partition it reached. Because the RTL had moved, the line numbers of
m04, m13 and m33, whose old text now appears on more than one line, were set
to the lines that follow from the drawn sources. No row was removed.

Equivalence proofs
------------------

Each job reads its unit at the reduced size with ``SYNTHESIS`` defined, so
the assertions are left out, and eqy cuts both netlists into partitions at
the nets that it matches by name. A register whose value differs in the
mutant only while nothing reads it is left unmatched, so the partitions that
read it are proved by temporal induction over a few clocks of history. Every
job was also run on a copy whose gate holds a second fault with an observable
effect, and each of these runs failed, as it must. The following table gives
the jobs.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - ID
     - Mutant and argument
     - Fault added for the failing run
   * - m11
     - ``orm_cpr_corr``: a loop runs one index past ``PAIRS``. The extra
       pass writes an element out of range, which is dropped. Every net
       matches, depth 2.
     - ``if (i_valid)`` inverted in the input register
   * - m23
     - ``orm_in``: ``blank_s5_r`` is set by reset. The flag is read only with
       ``valid_s5_r``, which the same reset clears. Both are unmatched,
       depth 2.
     - ``valid_s5_r`` also set by reset
   * - m28
     - ``orm_csr``: the field takes ``word[24:16]`` instead of
       ``word[23:16]``. The 8-bit ``lof_pilot_run`` drops bit 24 again, so
       every net matches, depth 2. The job reads the file list of
       ``orm_csr``.
     - The field takes ``word[24:17]``
   * - m22
     - ``orm_cpr_smooth``: ``shift_r`` is set by reset. Proved by
       invariants and a cone check, not by eqy (section Proof by
       invariants).
     - ``res_valid_r`` loads ``shift_r`` alone, and three more

Waivers
-------

Two rows are waived. Each gives the same outputs as the design in every run
that keeps the unit's input rules, for the reason below, and neither can be
proved by a matching of nets because its registers hold other values.

m12 (``orm_cpr``, the ring address wraps one word early). Both ring pointers
step with ``next_addr``, so the mutant runs a ring of ``RING_WORDS - 1``
words. A word is read exactly ``DELAY`` writes after it was written, and
``ap_occupancy`` holds the occupancy at or below ``DELAY``, which is 118
against 120 words at full size and 322 against 480 words in the reduced
build. A ring one word shorter therefore keeps every word until it is read,
and the read and write addresses never meet. ``last_live_r`` and
``end_ptr_r`` are compared for equality with ``rd_ptr_r`` only while they lie
within one occupancy of it, where a different modulus changes no result.

m27 (``orm_cfo_fine``, ``settle_r`` counts down). From zero the counter wraps
and reaches ``SETTLE`` after two clocks instead of six, so a drift whose
segment starts two to five clocks after its head moved is applied instead of
dropped as late. ``orm_cpr`` must deliver every drift at least six clocks
before that beat, and ``ap_not_late`` reports every drift that arrives later.
In a run that keeps the rule the head has settled in both designs when its
segment arrives, and a test that breaks the rule fails on the design itself.

Tests written for survivors
---------------------------

Two rows survived the tests of their units and are killed by tests written
for them from the specification.

m06 (``orm_tap_pass``, ``valid_d_r`` is set by reset and by a clear). After
a clear the pass takes one more symbol from its stale pair index. When the
clear comes just as the pass reaches its last symbol, that symbol is marked
last and gives a pass result outside an acquisition. The specification
requires a touched unit to stop a pass at any clock, so ``tap_stop_*``
touches segment 0 of 96 short streams, each one clock later after the coarse
estimate than the one before, which covers every clock of the first pass and
the start of the second. A last stream acquires as usual. The expected swaps,
events, coarse requests and levels come from the model. On the mutant
``ap_done_in_run`` fires.

m09 (``orm_top``, ``sf_epoch_r`` loads on any first beat). In traffic every
first beat carries the epoch of its superframe, so the load changes nothing.
The framer's output tag is held through a reset, however, so after a reset
the mutant takes the epoch of the framer's last beat when that beat was a
first beat. ``top_epoch_reduced`` feeds the clean channel of the whole-chain
tests one beat at a time and reads ``COMMIT`` after each, until ``epoch``
shows the first superframe start (epoch 1). The framer has then emitted
nothing after the first preamble beat. The input stays idle, a reset
follows, and ``COMMIT`` must read its reset value 0 until a superframe
starts. The mutant reads 0x10. The test runs a few hundred beats in the
simulator only, because a Verilator build of the whole chain takes minutes.

Proof by invariants
-------------------

m22 (``orm_cpr_smooth``, ``shift_r`` is set by reset) makes the ``res_*``
registers load once more after a reset. They are read only while
``res_valid_r`` is set, which needs ``shift_r`` and ``filled_r[CENTER]`` a
clock earlier, and the same reset clears ``filled_r``. An eqy job of this row
did not finish, because its partitions compare two copies of the weight
multipliers and the divider on inputs that are equal only under a condition.
SymbiYosys miters of both copies, ABC's ``dsec`` and ``scorr`` and ``abc
pdr`` did not finish within 10 to 35 minutes either.

The row is proved instead by checks that each read one copy of the design.
They run on the mutant and on the unchanged sources. The SymbiYosys job
``formal/mutants/m22.sby`` binds ``orm_formal_cpr_smooth_flag`` into
``orm_cpr_smooth``. The checker keeps the flag as the sources write it
(cleared by reset, then ``i_valid``) beside the flag under proof, and proves
by induction that from the first reset on:

1. both flags are equal while ``filled_r[CENTER]`` is set
2. when ``res_valid_r`` is set, both flags and ``filled_r[CENTER]`` were set
   a clock earlier.

``scripts/formal_cones.py`` reads the design with Yosys, flattens it, folds
the enables into the flip-flops and follows every path from a register to the
next register pin or output port. With the arguments in
``formal/mutants/m22.cones`` it shows that:

3. every ``res_*`` register is enabled by ``shift_r`` alone
4. the ``res_*`` registers reach only the data pins of registers that
   ``res_valid_r`` enables
5. ``shift_r`` reaches only the enables of the ``res_*`` registers and the
   data pin of ``res_valid_r``.

Equality follows by induction over the clocks, with both designs starting
from the same power-up state. Before the first reset they are the same
design. Suppose that at some clock every register other than ``shift_r`` and
``res_*`` holds the same value in both, and that the ``res_*`` registers agree
while ``res_valid_r`` is set. By (4) and (5), only ``res_valid_r`` and the
registers that it enables can read a difference. Where the two flags agree,
``res_valid_r`` is the same function of equal values. Where they differ,
``filled_r[CENTER]`` is clear by (1), so ``res_valid_r`` is cleared in both
by (2). A register that ``res_valid_r`` enables reads the ``res_*`` registers
only while it is set, and both designs then loaded them a clock earlier by
(2) and (3), from logic that reads neither ``shift_r`` nor ``res_*`` by (4)
and (5), so from equal values. No output reads ``shift_r`` or ``res_*``, so
the outputs agree. This last step is an argument on the checked facts and is
not itself checked by a tool.

Each check fails on a copy with a second fault, as it must. ``res_valid_r``
loading ``shift_r`` alone fails (2) on the mutant, and (1) without its
condition on ``filled_r[CENTER]`` fails on the mutant and passes on the
sources. A wprod stage that also loads on ``i_valid`` fails (4), and
``sum_valid_r`` also taking ``shift_r`` fails (5). The sby job and both cone
checks took 15 s in ``make mutants MUTANT_IDS=m22``.

Coverage
========

Coverage is taken from the Verilator runs of ``make test``. With
``COVERAGE=1``, which ``make coverage`` and ``make coverage-ci`` set whenever
one of them is a goal, the Verilator models of the tests in the coverage set
are built with ``--coverage-line --coverage-user`` and each run writes its
data beside its log, so no second build is needed. Given on the same command
line as ``make test``, either target reads that run. Given alone, it first
runs ``make test`` with ``RUN_KINDS=verilator`` on its set, which for
``make coverage`` is ``COVERAGE_TESTS`` (every test of ``make test`` unless
set). Tests that run in the simulator only (``top_clean_full`` and
``top_epoch_reduced``) give no data.

``scripts/coverage_report.py`` merges the data of the passing runs with
``verilator_coverage``, once for the reduced build (the tests with
``ORM_REDUCED`` and the ``common_*`` tests, whose design is the same at both
sizes) and once for the full size (every test without ``ORM_REDUCED``). It
writes the merged data, the annotated sources and ``summary.txt`` to
``$(BUILD)/coverage/``. Only files under ``rtl/`` count, and a unit is a
folder of ``rtl/`` or one module of ``rtl/common/``. A line counts as run
when any point on it was hit in any instance. Branches are the arms of
``if``, ``case`` and ``?:`` points in the merged data, and an arm counts as
taken when it was taken in any instance or model. Lines inside
``ifndef SYNTHESIS`` blocks are left out, because they hold assertions and
their bookkeeping. Every other exclusion is listed with its reason in
``dv/coverage_exclusions.txt``, by line range or by the text of its first and
last line.

``make coverage`` fails when a unit is below 90% of its lines or of its
branches at a measured size, when a file with processes has no data in the
reduced build, when a run that is not a listed known failure failed, when a
cover property of the RTL was never reached or is missing from the data, or
when an exclusion matches no point. At full size only the units with a
full-size Verilator test are judged, and the others are listed.
``COVERAGE_BUILDS`` names the sizes whose models get the counters and are
judged.

CI set
------

CI runs ``make coverage-ci`` on the command line of ``make test``. Its set
is every unit test of the reduced build and every ``common_*`` test, that is
every test of ``make test`` with ``ORM_REDUCED`` or a ``common_`` name, less
the whole-chain tests (``top_*``) and the detector's tests (``bcjr_*``). Only
the models of that set get the counters, and the whole-chain, detector and
full-size models are built as in ``make test``. The files of ``rtl/top/`` and
``rtl/bcjr/`` are then listed as not measured, and so is the detector's cover
property, instead of failing for want of data. The set leaves out the
whole-chain tests because the counters made the reduced whole-chain model
take 1,160 s to build against 752 s without them on the same loaded machine,
and that build is among the longest of CI. It leaves out the reduced
detector models, whose plain builds took 1,171 s and 1,208 s in a run of
``make test`` on 8 jobs, for the same reason.

The counters made the reduced ``tb_orm_tgt`` model take 154 s against 125 s
without them, and the small models of the set add a few hundred CPU seconds
in all. The report itself took about 4 s for 63 runs. With the set, ``.ci/run``
took 26 minutes and 181 CPU-minutes on an otherwise idle machine with 8
cores, and ``make coverage-ci`` met 90 % for every unit it measures (64
Verilator runs). The time on 2 cores is estimated at about 95 minutes from
the CPU time and was not measured.

Results
-------

The whole test set of ``make test`` at the reduced build was measured in two
parts, because the RTL of ``orm_tap``, ``orm_meq`` and ``orm_bcjr`` changed
while it ran. The first part ran every unit test of the reduced build but
those of these three units, every ``common_*`` test with
``common_pp_queue_range``, and 17 of the 26 whole-chain tests of
``make test``, on the RTL before those last changes. Every other unit's RTL
is the same in this release. The following table gives its figures, where
the rows of ``orm_tap``, ``orm_meq`` and ``orm_bcjr`` come from the
whole-chain tests alone, on their earlier RTL.

=====================  ===========  ======  ===========  ========
Unit                   Lines        Line %  Branches     Branch %
=====================  ===========  ======  ===========  ========
``orm_bcjr``           415/415      100.0   112/114      98.2
``orm_cfo``            275/280      98.2    72/72        100.0
``orm_cordic``         71/74        95.9    17/18        94.4
``orm_fifo``           24/24        100.0   14/14        100.0
``orm_pp_queue``       27/27        100.0   18/18        100.0
``orm_ram_1r1w``       28/28        100.0   18/18        100.0
``orm_ram_sp``         14/14        100.0   8/8          100.0
``orm_recip``          58/58        100.0   24/24        100.0
``orm_reset_pipe``     6/6          100.0   0/0          100.0
``orm_cpr``            778/779      99.9    255/256      99.6
``orm_csr``            294/294      100.0   40/40        100.0
``orm_frm``            383/385      99.5    115/116      99.1
``orm_in``             120/120      100.0   32/32        100.0
``orm_llr``            147/147      100.0   60/60        100.0
``orm_meq``            147/147      100.0   40/40        100.0
``orm_mon``            112/114      98.2    24/24        100.0
``orm_tap``            614/619      99.2    146/154      94.8
``orm_tgt``            470/512      91.8    114/116      98.3
``orm_top``            31/31        100.0   8/8          100.0
Total                  4014/4074    98.5    1117/1132    98.7
=====================  ===========  ======  ===========  ========

The second part ran the unit tests of ``orm_tap``, ``orm_meq`` and
``orm_bcjr`` on the RTL of this release. The following table gives its
figures for those three units.

=====================  ===========  ======  ===========  ========
Unit                   Lines        Line %  Branches     Branch %
=====================  ===========  ======  ===========  ========
``orm_bcjr``           444/445      99.8    115/118      97.5
``orm_meq``            147/147      100.0   40/40        100.0
``orm_tap``            638/639      99.8    155/160      96.9
=====================  ===========  ======  ===========  ========

It ran every reduced unit test of the three units, that is the four
``bcjr_reduced*`` tests, both ``meq_fir_*_reduced`` tests and the 14
``tap_*_reduced`` tests, 20 runs in all. The counters made the two reduced
detector models take 676 s and 432 s to build. ``cp_metric_wrap`` was
reached 14,154 times, all of them in ``bcjr_reduced_stress``, and the other
three detector tests do not reach it on this RTL. In the first part the
whole-chain tests reached it 148,494 times on the earlier detector RTL.

The following tests were not measured. The stimulus of 9 whole-chain tests
(``top_step_reduced``, ``top_run_85_reduced``, ``top_run_90_reduced``,
``top_tready_reduced``, ``top_clean_2tap_reduced``, ``top_gap_reduced``,
``top_flywheel_reduced``, ``top_bubbles_reduced`` and
``top_lof_reduced``) had not been written when the figures were due, with
two jobs on a machine loaded several times over its cores. Every full-size
test was left out for the same reason, so no full-size figure was measured
on this release.

Every unit measured meets 90% of its lines and of its branches. Before
``common_pp_queue_range`` was added, ``orm_pp_queue`` took 16 of its 18
branches, 88.9%. The two missed arms were the zero that a read at or past
``DEPTH`` returns, which the common blocks specification (section
Ping-pong queue) allows while no block is held and which
``common_pp_queue`` never does. The new test of
``dv/tb_cov_pp_queue/`` reads every such address on both ports after reset
and after each of three blocks, at ``DEPTH`` 96 and 5, and checks each word
of the blocks in between against the words it wrote. It passes in both
simulators and takes all 18 arms.

Verilator 5.052 never counts a line that is a ``return`` ending a ``case``
item of a function. A function of that form and one that assigns a variable
in each item and returns it after the ``case`` were run side by side in a
small example, and only the second counted its items. Such lines are shown
as missed even when they run. The operand selection of ``orm_tgt_solve``
is written that way, and its 34 lines make up most of the 42 lines missed in
``orm_tgt``, whose least-squares results the tests check bit for bit. They
are not excluded, because ``orm_tgt`` meets the target with them counted as
missed, and their own coverage is not known. The constant-table function of
``orm_cfo_coarse`` also shows as missed, because it is evaluated at
elaboration only. The other missed points were not examined one by one.

Accuracy measurement
====================

The accuracy target and its reference receiver are defined in the
specification, section Accuracy. This section gives how it is measured, the
figures reported beside it, and the last results. Every figure comes from
``dv/model/measure_accuracy.py`` and the scripts named below, and none of
them is part of CI.

Measurement
-----------

``make accuracy`` measures both accelerations on the accuracy channel
(200 MHz offset, 100 kHz linewidth, random polarization rotation and initial
phase, seed 1) with every register at its reset value. At each chain point
the model runs the full-size build from reset for enough superframes that
the valid segments after lock hold 400,000 bits (7.0 superframes of input),
and it measures four columns over exactly the same bits: the chain's model,
the reference, the pilot-only reference and the detector alone (section
Loss by term). The chain points run from the lowest up, by default 15 to
25 dB at 0.85 and 13 to 23 dB at 0.9, 1 dB apart, and stop above the first
point where the chain and the detector alone are below 2e-2.
``ACCURACY_CHAIN`` gives the points of an acceleration instead (for example
``ACCURACY_CHAIN="0.85:18,19,20 0.9:16,17,18"``), because a chain point
takes several CPU-minutes.

The two reference columns also run over a sweep of their own, without the
chain, from the lowest point up to the first where both are below 2e-2.
They count the data bits of the first 538 segments from the superframe in
which the chain locks, which are the chain's bits whenever every segment
after lock is valid. At every Es/N0 where a chain point exists, the two
counts must agree exactly, or the measurement fails. The crossings of the
reference and of the pilot-only reference are taken from this sweep, and
those of the chain and of the detector alone from the chain points.

The simulator then runs the full-size build at the two chain points that
bracket the model's crossing, and the chain's crossing is taken from the
LLRs that the RTL sent, which the testbench writes with ``+dump=FILE``. The
testbench also compares those packets bit for bit with the model.
``make accuracy`` fails when the gap exceeds 0.3 dB at either acceleration,
when a crossing is not bracketed, when a point holds fewer than 400,000 bits
or when a simulation fails. When the model stays above 2e-2 at every chain
point, the simulator runs the highest point, and the gap is reported as more
than that point's Es/N0 minus the reference's crossing, which fails.

CI keeps one point of each acceleration at 16 dB, ``top_accuracy_reduced``
and ``top_accuracy_90_reduced``, whose stimulus ``measure_accuracy.py gen``
writes with every register at reset. They check the RTL bit for bit against
the model and judge no BER.

Loss by term
------------

The following figures split the gap, each at BER 2e-2 and each taken from
the points of the sweep by the same interpolation.

==========================  ==========================================  =========================
Figure                      Definition                                  Target
==========================  ==========================================  =========================
Gap to pilot only           Chain minus the pilot-only reference        ``make accuracy-terms``
Detector alone              Chain minus the floating-point detector     ``make accuracy-terms``
                            on the chain's own detector input
Front end in steady state   Detector on the chain's input minus the     ``make accuracy-steady``
                            pilot-only reference, bits counted from
                            two superframes after lock
Pilot-only floor            Pilot-only reference minus the reference    ``make accuracy-floor``
==========================  ==========================================  =========================

The pilot-only reference is the reference with the carrier phase known only
at symbol 95 of every segment and symbol 63 of every preamble, interpolated
linearly in between after the ramp of the frequency offset is taken out. No
recovery that reads only the pilot runs can do better, so it is the best
pilot-only receiver. The detector alone is the floating-point max-log-MAP
detector on the samples that the model hands to ``orm_bcjr``, with the taps
(gain included) and the noise variance of each dimension that fit those
samples best in the least-squares sense, fitted over the valid segments
counted. Its distance to the chain is the loss of the fixed-point detector
and LLR unit, and its distance to the pilot-only reference is the loss of
the front end against its goal of 0.5 dB.

``make accuracy-steady`` reads the same points but counts the valid bits
from two superframes after lock (the start of the third superframe that the
chain emits) to the end of each run, about 280,000 bits a point, and fits
the detector's taps on those segments. Each point also reports the time to
steady state, in whole superframes after lock: the first superframe from
which the chain's BER, superframe by superframe, stays within 10 % of its
mean over the last three whole superframes of the run.

``make accuracy-terms`` and ``make accuracy-steady`` share the model points
of ``make accuracy`` and run no simulation, so they cost nothing after a run
of ``make accuracy``. A point is measured again only when the model's
sources have changed.

Results
-------

The following table gives the crossings of BER 2e-2 of the last run of
``make accuracy`` (full-size build, seed 1, every register at reset), in dB
of Es/N0. The floor is the pilot-only reference minus the reference.

============  =========  ==========  ========  =============  ===========  ======
Acceleration  Reference  Pilot only  Detector  Chain (model)  Chain (RTL)  Floor
============  =========  ==========  ========  =============  ===========  ======
0.85          15.58      16.32       19.25     19.35          19.35        0.74
0.9           14.10      14.62       15.99     16.04          16.04        0.52
============  =========  ==========  ========  =============  ===========  ======

The chain's gap to the reference is 3.76 dB at 0.85 and 1.95 dB at 0.9, so
the 0.3 dB target is missed. Against the best pilot-only receiver the chain
loses 3.02 dB and 1.42 dB, of which the detector alone accounts for 0.09 dB
and 0.05 dB. The front end therefore loses 2.93 dB and 1.37 dB against the
pilot-only reference, against its goal of 0.5 dB. At every point that the
simulator ran, the testbench matched the model's 629 packets bit for bit,
and the RTL's BER equals the model's. The following table gives the points,
each over 400,272 bits. The reference columns of the chain points equal
those of the reference sweep at the same Es/N0.

============  ==========  =========  ==========  ========  =============  ===========
Acceleration  Es/N0 (dB)  Reference  Pilot only  Detector  Chain (model)  Chain (RTL)
============  ==========  =========  ==========  ========  =============  ===========
0.85          15          0.0266     0.0345
0.85          16          0.0164     0.0229      0.0446    0.0458
0.85          17          0.00940    0.0151      0.0348    0.0355
0.85          18          0.00510    0.0101      0.0266    0.0273
0.85          19          0.00243    0.00674     0.0211    0.0215         0.0215
0.85          20          0.00116    0.00456     0.0171    0.0175         0.0175
0.9           13          0.0358     0.0416
0.9           14          0.0213     0.0272
0.9           15          0.0113     0.0166      0.0302    0.0315
0.9           16          0.00517    0.00920     0.0199    0.0204         0.0204
0.9           17          0.00216    0.00504     0.0125    0.0130         0.0130
============  ==========  =========  ==========  ========  =============  ===========

The following table gives the steady-state figures of the same points
(``make accuracy-steady``), counted from two superframes after lock to the
end of each run, 277,512 bits a point, in dB of Es/N0.

============  =========  ==========  ========  =============  ===================  ==============
Acceleration  Reference  Pilot only  Detector  Chain (model)  Front end, steady    Steady after
============  =========  ==========  ========  =============  ===================  ==============
0.85          15.67      16.45       19.07     19.20          2.61 (goal 0.5)      1 to 2 SF
0.9           14.13      14.65       15.88     15.96          1.23 (goal 0.5)      1 SF
============  =========  ==========  ========  =============  ===================  ==============

The chain's BER settles one superframe after lock at most points, two at
0.85 at 19 and 20 dB. At 0.9 and 17 dB it did not stay within the 10 % band
before the run ended. The front end thus misses its goal of 0.5 dB in
steady state as well, by 2.1 dB at 0.85 and 0.7 dB at 0.9.

Convergence
-----------

``make convergence`` runs the chain model from reset on the accuracy channel
for 16 superframes after lock, at both accelerations, at the Es/N0 where the
reference crosses 2e-2 (15.6 dB at 0.85 and 14.1 dB at 0.9) and 6 dB above.
For every superframe after lock it prints the valid segments, the chain's BER
over all emitted segments, the reference's BER over the same bits and the
mean pilot MSE that ``orm_cpr`` reports, per real dimension in squared
levels. The last line of a curve gives the means of the last eight
superframes and the number of superframes after lock from which the pilot
MSE stays within 15 % of that mean. ``CONVERGENCE_SET`` changes register fields (for example
``CONVERGENCE_SET="mu_trk_log2=10 leak_log2=15"``), so the step sizes and
loop gains can be chosen from the curve, and ``CONVERGENCE_JOBS`` sets how
many curves run at once.

The following table gives the curves of seed 1 with every register at
reset, over 16 superframes after lock. The reduced rows come from
``make convergence`` and the full-size rows from ``convergence.py --full``,
which ``make convergence CONVERGENCE_SIZE=full`` runs. Every segment after
lock was valid and no curve retrained. The BERs are those of superframes 1,
4, 8, 12 and 16 after lock, and the last column gives the means of the last
eight.

=========  ============  ==========  =============  ===========================================  ==========
Build      Acceleration  Es/N0 (dB)  Column         Superframes 1, 4, 8, 12, 16                  Last eight
=========  ============  ==========  =============  ===========================================  ==========
Reduced    0.85          15.6        Chain BER      0.0561, 0.0485, 0.0444, 0.0444, 0.0433       0.0451
Reduced    0.85          15.6        Reference BER  0.0224, 0.0228, 0.0204, 0.0206, 0.0204       0.0215
Reduced    0.85          15.6        Pilot MSE      0.221, 0.187, 0.192, 0.187, 0.217            0.187
Reduced    0.85          21.6        Chain BER      0.0179, 0.0111, 0.0084, 0.0096, 0.0090       0.0103
Reduced    0.85          21.6        Reference BER  0.00090, 0.00027, 0.0011, 0.00043, 0.00074   0.00059
Reduced    0.85          21.6        Pilot MSE      0.117, 0.092, 0.094, 0.090, 0.101            0.091
Reduced    0.9           14.1        Chain BER      0.0507, 0.0434, 0.0380, 0.0386, 0.0374       0.0385
Reduced    0.9           14.1        Reference BER  0.0218, 0.0217, 0.0195, 0.0203, 0.0199       0.0206
Reduced    0.9           14.1        Pilot MSE      0.242, 0.210, 0.218, 0.216, 0.249            0.215
Reduced    0.9           20.1        Chain BER      0.0070, 0.0029, 0.0024, 0.0021, 0.0041       0.0031
Reduced    0.9           20.1        Reference BER  0.00019, 0.00015, 0.00016, 0.00004, 0        0.00007
Reduced    0.9           20.1        Pilot MSE      0.095, 0.072, 0.076, 0.075, 0.088            0.076
Full size  0.85          15.6        Chain BER      0.0558, 0.0524, 0.0428, 0.0487, 0.0441       0.0460
Full size  0.85          15.6        Reference BER  0.0224, 0.0214, 0.0202, 0.0208, 0.0214       0.0209
Full size  0.85          15.6        Pilot MSE      0.221, 0.198, 0.173, 0.177, 0.197            0.183
Full size  0.85          21.6        Chain BER      0.0155, 0.0150, 0.0087, 0.0125, 0.0095       0.0104
Full size  0.85          21.6        Reference BER  0.00065, 0.00049, 0.00042, 0.00090, 0.00061  0.00069
Full size  0.85          21.6        Pilot MSE      0.111, 0.099, 0.090, 0.087, 0.096            0.089
Full size  0.9           14.1        Chain BER      0.0448, 0.0442, 0.0402, 0.0396, 0.0370       0.0390
Full size  0.9           14.1        Reference BER  0.0216, 0.0211, 0.0209, 0.0214, 0.0201       0.0209
Full size  0.9           14.1        Pilot MSE      0.257, 0.219, 0.183, 0.203, 0.214            0.207
Full size  0.9           20.1        Chain BER      0.0055, 0.0034, 0.0022, 0.0036, 0.0031       0.0032
Full size  0.9           20.1        Reference BER  0.00023, 0.00002, 0.00001, 0.00001, 0.00003  0.00004
Full size  0.9           20.1        Pilot MSE      0.094, 0.075, 0.068, 0.074, 0.074            0.073
=========  ============  ==========  =============  ===========================================  ==========

The full-size rows at the crossing were run before the chain model found its
feedback window by window. The new model writes the same bytes for every
whole-chain case compared (below), so they stand.

The chain's BER falls slowly over the 16 superframes, from 2.5 to 2.1 times
the reference's at 0.85 and from 2.3 to 1.9 times at 0.9 in the reduced
build. The pilot MSE settles within the first superframes and then varies
from one superframe to the next by up to about a quarter of its mean. In
the reduced build it stays within 15 % of its last mean only from
superframe 15 at 21.6 dB, and never for the whole tail in the other three
curves. At full size it stays within 15 % from superframe 3 in both curves
6 dB above. There the chain stays 15 to 80 times above the reference, whose
few tens of errors at 0.9 make that ratio coarse, so most of the loss is a
floor of the front end rather than a slow convergence, and a large part of
it lies in the carrier phase (section Decision-directed phase refinement).

The chain model closes the loops of the chain (the fine drift from
``orm_cpr`` to ``orm_cfo``, coarse requests, segment reports and tracking
targets to ``orm_tap``, and the fitted targets of ``orm_tgt``) one window of
beats at a time. Each window runs the unit models from the states saved at
its start until its feedback repeats, and one pass over the whole stream
then confirms the feedback. The model of ``top_run_85_reduced`` (5.3
superframes) took 213 s of CPU time when every pass ran over the whole
stream (48 passes), and takes 39 s now. The same case takes 86 s over 10.3
superframes and 173 s over 22.3 superframes (the length of
``top_run_long_85_reduced``), so the time grows in proportion to the run.
These times were taken by running the case's model alone from Python, on a
loaded machine. The expected files of ``top_clean_reduced``,
``top_run_85_reduced``, ``top_run_90_reduced``, ``top_blank_reduced``,
``top_step_reduced``, ``top_offset_pos_reduced``, ``top_gap_reduced``,
``top_tgt_mode_reduced`` and ``top_clean_full`` are byte-identical between
the two models.

Decision-directed phase refinement
----------------------------------

This is a study in the floating-point model, ``make dd-study``
(``dv/model/dd_study.py``). No RTL implements it.

Each segment is first detected with the phase that the pilots give. The
hard decisions of the max-log-MAP detector, which are those of a
hard-decision Viterbi detector of the segment from its known end states, are
taken as tentative symbols, and the pilots replace their own decisions. The
target output of the tentative symbols is formed for every symbol, and the
phase of every symbol is the angle of the received symbol times the
conjugate of that output, summed over both polarizations and averaged over a
centred window of ``W`` symbols that stays inside the segment. The segment is
turned back by that phase and detected again. The study applies it to the
pilot-only reference, where it shows how much of the pilot-only floor it can
recover, and to the chain's own detector input saved by
``make accuracy-terms``, where the detector's taps and noise variance are
fitted again after the rotation.

The following table gives the crossings of BER 2e-2 on the genie front end
(seed 1, 4 superframes of every segment) for a window of 33 symbols, which
was the best or within 0.01 dB of the best of the windows 9, 17, 33, 49 and
97 at both accelerations.

============  =========  ==========  =========  ==========  ===============
Acceleration  Reference  Pilot only  Refined    Recovered   Left to recover
============  =========  ==========  =========  ==========  ===============
0.85          15.59 dB   16.44 dB    16.01 dB   0.43 dB     0.42 dB
0.9           14.08 dB   14.57 dB    14.34 dB   0.24 dB     0.25 dB
============  =========  ==========  =========  ==========  ===============

The refinement recovers about half of the pilot-only floor at both
accelerations. On the chain's own detector input its gain is larger,
because the chain's phase error is larger than that of exact pilots. The
following table gives the BER before and after the refinement at the chain
points of the last ``make accuracy`` run, each over the 400,272 bits of the
accuracy column.

============  ==========  ========  =======
Acceleration  Es/N0 (dB)  Detector  Refined
============  ==========  ========  =======
0.85          16          0.0447    0.0370
0.85          17          0.0347    0.0263
0.85          18          0.0266    0.0183
0.85          19          0.0210    0.0135
0.85          20          0.0171    0.00983
0.9           15          0.0301    0.0246
0.9           16          0.0199    0.0136
0.9           17          0.0124    0.00713
============  ==========  ========  =======

The detector on the chain's input crosses 2e-2 at 19.24 dB (0.85) and
15.99 dB (0.9), and after the refinement at 17.76 dB and 15.34 dB. The
refinement would therefore recover 1.49 dB of the 3.76 dB gap at 0.85 and
0.65 dB of the 1.95 dB gap at 0.9, leaving about 2.2 dB and 1.3 dB, still
far above the 0.3 dB limit.

The following table gives what the refinement would add at full size. It is
an estimate from the architecture's structure and from the measured area of
the detector array (688,623 um2 for 40 engines, ``make synth-bcjr``); no
RTL was written or synthesized for it.

==========================  ====================================================
Item                        Estimate at full size
==========================  ====================================================
Tentative detectors         40 hard-decision Viterbi engines (10 a dimension,
                            one segment every 120 clocks each), each one
                            forward recursion of the detector's 16-state
                            add-compare-select with register-exchange
                            survivors (16 x 96 x 2 bits), about 45 % of a
                            detector engine: about 310,000 um2
Multipliers                 160 in the engines' branch metrics (one square and
                            three products a step), 64 for the phase detector
                            (received symbol times the conjugate target
                            output, 8 symbols and 2 polarizations a clock),
                            64 for the rotation
Phase                       8 vectoring CORDICs a clock and a running sum of
                            the window for each polarization
RAM                         A 1R1W delay ring for the segments in flight,
                            about 156 x 384 bits, beside the carrier unit's
                            ring of 120 x 384 bits
Latency                     12 clocks of segment load, about 110 for the
                            Viterbi run (96 steps and the pipeline, as the
                            detector's run) and about 30 for the window,
                            angle and rotation: about 150 clocks
==========================  ====================================================

With the measured latency of 305 clocks (``top_clean_full``), the
refinement would bring the full-size latency to about 455 clocks, above the
400-clock limit. A traceback instead of register exchange would add 96 more.
Running the tentative pass as a second pass of the detector array instead
would double the array (about 690,000 um2) at a similar latency.

Netlist checks
==============

The netlist checks compare the synthesized and routed netlists with the RTL
and run a test on a netlist. Their commands and the tool of each step are
described in ``tools/README.rst``. The following table gives the targets.

===========================  ================================================
Target                       Check
===========================  ================================================
``make equiv``               Synthesized netlist against the RTL
``make equiv-routed``        Routed netlist of ``make pnr`` against the RTL
``make equiv-units``         Reduced build against the RTL, piece by piece
``make gls``                 A test on the synthesized netlist, from X
``make gls-routed``          A test on the routed netlist, from X
===========================  ================================================

Without ``UNIT`` each target takes the reduced ``orm_top`` that ``make pnr``
lays out, and ``make gls`` runs ``top_clean_reduced``. With ``UNIT=m`` it
takes module ``m`` at full size, or at the reduced size with
``SIZE=reduced``. The netlist runs use the typical-corner cell models without
timing, so they check function and the start from X, not timing. The
equivalence check compares the memory macros at their pins only.

Results
-------

The whole reduced ``orm_top`` (2,245,006 cells) was given to ``make equiv``
with a budget of 1,500 s. It gave no answer (exit status 2), which counts as
a failure. Checked alone with ``make equiv UNIT=m SIZE=reduced``, without the
synthesis stages as hints, ``orm_frm`` gave no answer in 1,500 s with 453
compare points open and ``orm_meq`` with 7,727.

``make equiv-units`` proves the reduced build in pieces instead. A split
piece is synthesized and compared with its submodules as black boxes,
compared at their pins, and each submodule, once for each set of parameters
that the reduced build gives it, is a piece of its own. ``orm_top``'s own
logic is the first piece, with the units as boxes. The detector array is
proved with its engine as a box, and the engine at the reduced build's
parameters is split down to its recursions, whose branch metric,
add-compare-select, combine and RAM stages are proved once for each set of
parameters and serve every engine. Each piece is synthesized with the
flow's constraints and with its stages kept as hints. The pieces prove a
netlist built module by module against the RTL, not the flat netlist that
``make pnr`` lays out, which no check has proved.

The following table gives each piece with the result that
``make equiv-units`` keeps for the final sources, as ``EQ_PLAN=1`` lists it.
The runs had ``EQ_PIECE_BUDGET`` at 1,200 s and two pieces at a time on a
machine loaded several times over its cores. A piece marked boxed holds its
submodules as boxes. A module that sits in several pieces is listed under
the first.

=========================================================  =============================  =======  =============================  ========
Piece                                                      Within                         Cells    Result                         Time (s)
=========================================================  =============================  =======  =============================  ========
``orm_top``, boxed                                         -                              83       Proved                         10
``orm_reset_pipe`` (OUTPUTS=12, STAGES=2)                  ``orm_top``                    26       Proved                         4
``orm_in``                                                 ``orm_top``                    3,957    Proved                         34
``orm_frm``, boxed                                         ``orm_top``                    5        Proved                         10
``orm_cfo``                                                ``orm_top``                    33,950   Proved                         350
``orm_meq``, boxed                                         ``orm_top``                    12,183   Proved                         31
``orm_cpr``, boxed                                         ``orm_top``                    3,674    Proved                         11
``orm_tgt``                                                ``orm_top``                    45,794   Proved                         339
``orm_tap``, boxed                                         ``orm_top``                    8,814    Proved                         32
``orm_bcjr``, boxed                                        ``orm_top``                    979      Proved                         9
``orm_llr``                                                ``orm_top``                    8,064    Proved                         31
``orm_mon``                                                ``orm_top``                    8,038    Proved                         44
``orm_csr``                                                ``orm_top``                    6,815    Proved                         24
``orm_frm_corr``                                           ``orm_frm``                    24,184   Proved                         393
``orm_frm_align``                                          ``orm_frm``                    19,255   Proved                         22
``orm_frm_prbs``                                           ``orm_frm``                    953      Proved                         7
``orm_frm_sync``                                           ``orm_frm``                    1,634    Proved                         6
``orm_meq_fir``                                            ``orm_meq``                    31,119   Proved                         394
``orm_ram_1r1w`` (WIDTH=140, WORDS=480)                    ``orm_cpr``                    1,207    Proved                         7
``orm_cpr_corr``                                           ``orm_cpr``                    26,115   Proved                         206
``orm_cpr_raw``                                            ``orm_cpr``                    4,696    Proved                         18
``orm_cpr_smooth``                                         ``orm_cpr``                    9,370    Proved                         38
``orm_cpr_interp``                                         ``orm_cpr``                    2,910    Proved                         12
``orm_cpr_rotate``                                         ``orm_cpr``                    17,132   Proved                         84
``orm_cpr_pilot``                                          ``orm_cpr``                    4,878    Proved                         160
``orm_cpr_nrg``                                            ``orm_cpr``                    9,333    Proved                         34
``orm_ram_1r1w`` (WIDTH=160, WORDS=32)                     ``orm_tap``                    1,163    Proved                         5
``orm_tap_pass``, boxed                                    ``orm_tap``                    237,828  No answer, 8,730 points open   1393
``orm_tap_track``, boxed                                   ``orm_tap``                    306,450  No answer, 13,214 points open  1350
``orm_bcjr_dispatch``                                      ``orm_bcjr``                   114      Proved                         6
``orm_bcjr_load``                                          ``orm_bcjr``                   54,679   Proved                         230
``orm_bcjr_collect``                                       ``orm_bcjr``                   1,501    Proved                         8
``orm_bcjr_engine``, boxed                                 ``orm_bcjr``                   17,941   Proved                         53
``orm_recip`` (IN_W=28, MANT_W=16, STEPS=1, TABLE_BITS=8)  ``orm_tap_pass``               1,454    Proved                         45
``orm_cfo_sincos``                                         ``orm_tap_pass``               883      Proved                         8
``orm_cfo_rot`` (IN_W=10, SHIFT=11)                        ``orm_tap_pass``               1,180    Proved                         11
``orm_ram_1r1w`` (WIDTH=520, WORDS=32)                     ``orm_tap_track``              3,701    Proved                         10
``orm_tap_err``                                            ``orm_tap_track``              10,023   Proved                         74
``orm_pp_queue`` (DEPTH=48, WIDTH=24)                      ``orm_bcjr_engine``            9,565    Proved                         22
``orm_bcjr_dim``, boxed                                    ``orm_bcjr_engine``            22,718   Proved                         46
``orm_bcjr_rec`` (BACKWARD=0), boxed                       ``orm_bcjr_dim``               2,182    Proved                         8
``orm_bcjr_rec`` (BACKWARD=1), boxed                       ``orm_bcjr_dim``               2,216    Proved                         9
``orm_bcjr_bm``                                            ``orm_bcjr_rec`` (BACKWARD=0)  18,852   Proved                         75
``orm_bcjr_acs`` (BACKWARD=0)                              ``orm_bcjr_rec`` (BACKWARD=0)  3,860    Proved                         9
``orm_ram_sp`` (WIDTH=224, WORDS=47)                       ``orm_bcjr_rec`` (BACKWARD=0)  232      Proved                         4
``orm_bcjr_combine``                                       ``orm_bcjr_rec`` (BACKWARD=0)  9,110    Proved                         25
``orm_bcjr_acs`` (BACKWARD=1)                              ``orm_bcjr_rec`` (BACKWARD=1)  3,809    Proved                         8
=========================================================  =============================  =======  =============================  ========

45 of the 47 pieces are proved. ``orm_tap_pass`` gave no answer with its
reciprocal, sine and cosine, rotation and FIR submodules boxed, because its
own products (237,828 cells in all) remain. ``orm_tap_track`` gave no answer with its RAM
and error submodules boxed (306,450 cells, 13,214 points open). Both had also
given no answer when checked whole. ``orm_frm_corr`` was proved in 393 s in a
first run. A later run of byte-identical reference and netlist gave no answer
within 1,200 s with 749 points open on a more loaded machine, so its proof
rests on the first run, and the budget is close to what such pieces need.

No routed netlist of the reduced build exists, because its layout did not
finish (README, known issues), so neither ``make equiv-routed`` nor
``make gls-routed`` has run on it, and no top-level test has run on a
netlist.

What was not run
================

The following items were not run or are not complete.

- Mutant runs use the simulator and the reduced-size tests only. Verilator
  checks only that each mutated copy still elaborates.
- The last step of the proof of m22 is an argument on the facts that its
  checks prove, not a check by a tool (section Proof by invariants).
- No check proves the flat netlist of the reduced build that ``make pnr``
  lays out. ``make equiv-units`` proves a netlist synthesized module by
  module, and two of its pieces, ``orm_tap_pass`` and ``orm_tap_track``,
  have no proof (section Netlist checks).
- Coverage was measured at the reduced build only, without 9 of the 26
  whole-chain tests of ``make test`` and some unit tests, and partly on the
  RTL before the last changes to ``orm_tap``, ``orm_meq`` and ``orm_bcjr``
  (section Coverage). The full size was not measured.
- 30 of the 32 window jobs of the add-compare-select run only in
  ``make formal``, which was not run on this release.
- The dispatch proof abstracts each engine as one segment at a time with a
  fixed delay. The ping-pong input queue of ``orm_bcjr_engine`` and its early
  free signal are not part of the proof, and are checked by
  ``ap_engine_free`` and ``ap_write_free`` in simulation.
- The window proof takes the branch metrics as free inputs in 0 to 511. It
  does not prove that ``orm_bcjr_bm`` saturates to 9 bits, which the
  detector tests check.
- Every curve of ``make convergence`` uses seed 1.
- The area, multipliers, RAM and latency of the decision-directed
  refinement are estimates. No RTL was written or synthesized for it.
- The accuracy points use seed 1 only.
