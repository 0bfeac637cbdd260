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

The following table gives the three make targets of this work, which are
defined in ``mk/qa.mk``.

=================  ===========================================================
Target             Work
=================  ===========================================================
``make formal``    Every proof, then every proof again with its planted fault
``make mutants``   Every mutant of ``dv/mutants.tsv`` on a copy of the tree
``make coverage``  Verilator line and branch coverage of one test a unit
=================  ===========================================================

All three write below ``$(BUILD)`` only and need the tools of the README
(SymbiYosys with Yosys and its ``read_slang`` front end, Verilator 5.052 and
the simulator). They are not part of CI yet.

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
     - ``frm_*_lock``, ``frm_*_lof``, ``frm_*_pilot``
     - ``ap_lock_needs_matches``, ``ap_third_miss_drops``, model compare
   * - Pi/2 phase step
     - ``cpr_step_*``
     - Bit-exact compare with the model
   * - Blanking and loss of signal
     - ``in_*_blank``, ``in_*_los``
     - Bit-exact compare with the model
   * - Target taps rewritten under traffic
     - ``cpr_target_*``, ``top_commit_*``
     - Bit-exact compare per segment
   * - Commit in verify and in hunt
     - ``csr_*``, ``top_commit_*``
     - ``ap_commit_at_boundary``, ``ap_cfg_only_on_commit``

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
       delay of RUN_LAST (104) clocks from its last input beat to its done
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
fails ``make formal``. In the last run all 36 jobs passed and every planted
fault of section 3.2 gave a counterexample. With ``-j4`` the run took about
25 minutes, most of it in the 32 window jobs and the dispatch proof.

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
and 15 on datapath lines, drawn once with ``shuf`` from the RTL of the units
(packages left out) by ``scripts/mutants.py draw``. The random source is a
byte stream made from a fixed text, so the draw can be repeated on the same
sources. Each row keeps the old text of its line, and a run finds the line
by that text when the file has changed since the draw. Each line's
fault comes from a fixed list of operators: swap ``==`` and ``!=``, ``<`` and
``<=``, ``>`` and ``>=``, ``+`` and ``-``, ``&&`` and ``||``, ``&`` and ``|``,
invert a condition, drop a negation, invert a bit constant and move a
constant by one. ``make mutants`` applies every mutant to its own copy of the
tree under ``$(BUILD)/mutants/``, checks that the copy still elaborates, runs
the named reduced-size tests in the simulator and records the result. A
build error or a wall-clock time-out is not a kill, while a failure of the
cycle watchdog of a testbench is. ``make mutants`` fails while any mutant
that was run survives, and ``MUTANT_IDS`` selects rows. A later draw adds
rows with ``scripts/mutants.py draw --add``.

Units whose own tests failed when the table was drawn (``orm_cfo`` and the
top level) are marked "not run yet" and join the run once their tests pass.
The following table gives the result of the run.

========  ======  ========  ===========  =====
Kind      Killed  Survived  Not run yet  Total
========  ======  ========  ===========  =====
Control   10      4         1            15
Datapath  10      3         2            15
Total     20      7         3            30
========  ======  ========  ===========  =====

The following table gives every survivor and what is known about it. None is
waived yet.

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - ID
     - Mutant
     - Finding
   * - m01
     - ``orm_ram_sp``: one more macro row is generated
     - The extra row is never selected. Equivalent in function, no proof yet.
   * - m06
     - ``orm_tap_pass``: ``valid_d_r`` is set by reset
     - Test gap. The tests do not see one false valid after a reset or a
       clear.
   * - m11
     - ``orm_cpr_corr``: a loop runs one index past ``PAIRS``
     - The extra iteration writes an element out of range, which is
       ignored. Likely equivalent, no proof yet.
   * - m12
     - ``orm_cpr``: the ring address wraps one word early
     - Not caught by ``cpr_n2_reduced`` or ``cpr_step_reduced``. Either the
       ring has a spare word or no test fills it.
   * - m22
     - ``orm_cpr_smooth``: ``shift_r`` is set by reset
     - Test gap. The tests do not catch a wrong reset value of this flag.
   * - m23
     - ``orm_in``: ``blank_s5_r`` is set by reset
     - Test gap. The tests do not catch a wrong reset value of this flag.
   * - m28
     - ``orm_csr``: the field takes ``word[24:16]`` instead of
       ``word[23:16]``
     - Equivalent: the 8-bit field drops bit 24 again.

Coverage
========

``make coverage`` builds one test of every unit with ``--coverage-line
--coverage-user``, runs it, merges the data with ``verilator_coverage`` and
writes the annotated sources, ``merged.info`` and ``summary.txt`` to
``$(BUILD)/coverage/``. Only files under ``rtl/`` count. Lines inside
``ifndef SYNTHESIS`` blocks are left out, because they hold assertions and
their bookkeeping. Every other exclusion must be listed with its reason in
``dv/coverage_exclusions.txt``, which has none. A test that fails gives no
data. The target is 90% of lines and of branches. The following table gives
the figures of the last run.

=====================  ===========  ======  ===========  ========
Unit                   Lines        Line %  Branches     Branch %
=====================  ===========  ======  ===========  ========
``orm_bcjr``           356/357      99.7    197/198      99.5
``orm_cfo``            270/280      96.4    118/124      95.2
``orm_cordic``         71/74        95.9    83/87        95.4
``orm_fifo``           24/24        100.0   33/33        100.0
``orm_pp_queue``       25/25        100.0   33/33        100.0
``orm_ram_1r1w``       28/43        65.1    34/50        68.0
``orm_ram_sp``         14/29        48.3    14/30        46.7
``orm_recip``          58/58        100.0   71/71        100.0
``orm_reset_pipe``     6/6          100.0   6/6          100.0
``orm_cpr``            621/633      98.1    299/310      96.5
``orm_csr``            239/239      100.0   38/38        100.0
``orm_frm``            373/380      98.2    165/170      97.1
``orm_in``             120/120      100.0   38/38        100.0
``orm_llr``            144/147      98.0    72/76        94.7
``orm_meq``            132/132      100.0   83/83        100.0
``orm_mon``            9/9          100.0   12/12        100.0
``orm_tap``            243/250      97.2    86/90        95.6
``orm_tgt``            61/62        98.4    39/40        97.5
Total                  2794/2868    97.4    1421/1489    95.4
=====================  ===========  ======  ===========  ========

The run used one reduced-size test of each unit: ``bcjr_reduced``,
``cfo_coarse_reduced``, ``cpr_n2_reduced``, ``csr_reduced``,
``frm_reduced_lock``, ``in_reduced_blank``, ``llr_reduced``,
``meq_fir_reduced``, ``tap_acq_reduced``, ``tgt_fixed_reduced`` and the six
``common_*`` tests. The figures leave out ``orm_top``, which has no data
because ``top_clean_reduced`` fails (``ap_reciprocals_in_step`` of
``orm_tgt`` fires in Verilator). The totals are
therefore above the 90% target only for the files measured, and
``make coverage`` fails until every file with procedural code has data.
Files of instances and continuous assignments alone (``orm_frm.sv``) have no
points. The RAM wrappers are low
because only the macro or the flop branch of each instance is built at one
size. The full-size build was not measured.

What was not run
================

The following items were not run or are not complete.

- The mutants of ``orm_cfo`` (m19, m27) and of the top level (m09) were not
  run, because ``cfo_fine_reduced`` and ``top_clean_reduced`` failed in the
  simulator when the table was drawn.
- Mutant runs use the simulator and the reduced-size tests only. Verilator
  checks only that each mutated copy still elaborates.
- No survivor has a new test or an equivalence proof yet. A run of eqy on
  m28 did not finish within 10 minutes on the whole of ``orm_csr``.
- Coverage was measured at the reduced size only, with one test a unit, and
  without the top-level test.
- The dispatch proof abstracts each engine as one segment at a time with a
  fixed delay. The ping-pong input queue of ``orm_bcjr_engine`` and its early
  free signal are not part of the proof, and are checked by
  ``ap_engine_free`` and ``ap_write_free`` in simulation.
- The window proof takes the branch metrics as free inputs in 0 to 511. It
  does not prove that ``orm_bcjr_bm`` saturates to 9 bits, which the
  detector tests check.
