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
the simulator). CI runs none of them, only ``make mutants-ci``, the subset
of ``make mutants`` described in section Mutants.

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
mutated copy (gate) with the unchanged sources (gold). A job that fails or
does not finish leaves its row not proved. ``make mutants`` fails while any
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
Datapath  11      2           1       1           0         15
Total     24      3           2       1           0         30
========  ======  ==========  ======  ==========  ========  =====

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

Not proved
----------

m22 (``orm_cpr_smooth``, ``shift_r`` is set by reset) is equivalent by the
argument below, but no proof of it finished. The ``res_*`` registers load
once more after a reset. They are read only when ``res_valid_r`` is set,
which needs ``shift_r`` and ``filled_r[CENTER]`` a clock earlier, and the
same reset clears ``filled_r``, so no output can differ.

The job ``formal/mutants/m22.eqy`` leaves ``shift_r`` and the ``res_*``
registers unmatched and amends the partitions that read ``filled_r`` with its
logic, so that three clocks of history reach back to the reset. It proves
every partition except the nine ``wprod_r`` ones, where the induction over
the weight multiplier does not finish within the job's limit. A copy of the
job with a second strategy, SymbiYosys with bitwuzla at depth 3, did not
finish the first of those partitions within 10 minutes either. With two
clocks of history the job fails, as it should, on a start state in which
``shift_r`` differs without a reset before it. Another attempt was run outside
the table: a SymbiYosys miter of both copies from one power-up state, with the
invariants that every other register matches, that ``shift_r`` differs only
while ``filled_r[CENTER]`` is clear, and that the ``res_*`` registers match
whenever ``res_valid_r`` is set. Its induction step did not finish within 20
minutes with yices or bitwuzla, nor within 10 minutes when split by the value
of ``res_valid_r``. The solvers must show that two copies of the multipliers
and the divider give equal results on inputs that are equal only under a
condition, which they do not do within these limits.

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
``orm_bcjr``           419/419      100.0   443/445      99.6
``orm_cfo``            274/280      97.9    316/323      97.8
``orm_cordic``         71/74        95.9    83/87        95.4
``orm_fifo``           24/24        100.0   33/33        100.0
``orm_pp_queue``       27/27        100.0   35/37        94.6
``orm_ram_1r1w``       28/43        65.1    34/50        68.0
``orm_ram_sp``         14/29        48.3    14/30        46.7
``orm_recip``          58/58        100.0   71/71        100.0
``orm_reset_pipe``     6/6          100.0   6/6          100.0
``orm_cpr``            730/739      98.8    904/919      98.4
``orm_csr``            292/292      100.0   317/317      100.0
``orm_frm``            455/463      98.3    504/522      96.6
``orm_in``             120/120      100.0   139/139      100.0
``orm_llr``            144/147      98.0    178/183      97.3
``orm_meq``            142/142      100.0   165/165      100.0
``orm_mon``            93/95        97.9    111/114      97.4
``orm_tap``            498/538      92.6    568/623      91.2
``orm_tgt``            306/481      63.6    361/559      64.6
``orm_top``            30/31        96.8    7/8          87.5
Total                  3731/4008    93.1    4289/4631    92.6
=====================  ===========  ======  ===========  ========

The run used one reduced-size test of each unit: ``bcjr_reduced``,
``cfo_coarse_reduced``, ``cpr_n2_reduced``, ``csr_reduced``,
``frm_reduced_lock``, ``in_reduced_blank``, ``llr_reduced``,
``meq_fir_reduced``, ``tap_acq_reduced``, ``tgt_fixed_reduced``,
``top_clean_reduced`` and the six ``common_*`` tests. Every file with
procedural code has data, and the totals meet the 90% target. Files of
instances and continuous assignments alone (``orm_frm.sv``) have no points.

Four figures are below the target. The RAM wrappers are low because only
the macro or the flop branch of each instance is built at one size.
``orm_tgt`` is low because ``tgt_fixed_reduced`` and ``top_clean_reduced``
hold fixed target taps, so the least-squares fit of ``orm_tgt_solve`` and the
fitted-set slots of ``orm_tgt`` are not run. The tests that reach them
(``top_ls*``, ``top_tgt_mode_*``) are not in the coverage set. Most points
missed in ``orm_tap`` (the touched unit, the retrain hold and a held
``CTRL.retrain``), ``orm_frm_sync`` (loss of frame after missed preambles)
and ``orm_llr_fifo`` (the skid register under back pressure) are reached by
other tests of those units that are not in the set either. The branch that
missed in ``orm_top`` counts the idle clocks of an empty chain, which
``top_clean_reduced`` never reaches after its traffic starts. The full-size
build was not measured.

Accuracy measurement
====================

The accuracy target compares the hard-decision BER of the chain, taken from
the signs of the LLRs on the AXI4-Stream port, with that of the
floating-point max-log-MAP detector given the true target taps. Both are
measured at accelerations 0.85 and 0.9, with a 200 MHz offset, a 100 kHz
linewidth, a random polarization rotation and random initial phase, on
every point of an Es/N0 sweep. ``make accuracy`` runs the measurement with
``dv/model/measure_accuracy.py`` and fails when a gap exceeds 0.3 dB or a
crossing is not bracketed.

Reference detector
------------------

The reference receives the same 8-bit samples as the RTL, divided by the
channel gain and turned back by the true carrier phase of every sample. A
least-squares 2x2 T/2 equalizer of 11 taps, the length of the chain's FIR, is
trained on every symbol sent and shapes the samples to the target. Its
residual variance in each real dimension is the noise variance of that
dimension. The floating-point max-log-MAP of ``detect_float.py`` then
detects each segment alone, from the two known symbols before it to its three
pilots, as the chain does. Both detectors are counted over the same bits,
the data symbols of the first valid segments that the chain emits, with at
least 400,000 bits a point.

A second floating-point max-log-MAP detects the chain's own detector input,
the rotated samples that the model hands to ``orm_bcjr`` for each emitted
segment, with the true target taps. Its noise variance in each dimension is
the mean square error of those samples against the true target output. The
report gives its BER in the column ``detector``. Its distance to the chain
is the loss of the fixed-point detector and LLR unit alone, and its distance
to the reference is the loss of the front end.

The chain and the reference use one fixed target per acceleration, the
least-squares target of the channel. It is the monic 3-tap target that,
together with a 2x2 equalizer of 11 taps, minimizes the mean square error
against the target output, fitted on 1.5 superframes of the channel with the
true carrier phase at the design Es/N0 and rounded to 7 fraction bits.
``measure_accuracy.py target`` prints it, and a self-test of the model checks
the table against it. The reset target (1, 0.5, 0.25) leaves the reference
above BER 2e-2 at every Es/N0 at acceleration 0.85, so it cannot be measured
there. The following table gives the targets (as ``tgt_h`` and ``train_h``)
and the sweep.

============  ===============  ==========  ===========================
Acceleration  Target           Design      Es/N0 points (dB)
============  ===============  ==========  ===========================
0.85          128, 77, -35     16 dB       15 to 23, 1 dB apart
0.9           128, 52, -47     14 dB       13 to 21, 1 dB apart
============  ===============  ==========  ===========================

Besides the target, the chain runs with the register values below at every
point, because the reset values of the tracking loop, the carrier smoothing
and the fine frequency loop leave it far from its best on this channel (BER
0.073 against 0.042 at 0.85 and 17 dB in the model). Every other register
keeps its reset value.

=================  ===========  =======
Register field     Reset value  Used
=================  ===========  =======
``mu_trk_log2``    12           10
``leak_log2``      12           15
``cpr_span``       4            0
``cfo_kp``         0x10         0x40
``cfo_ki``         0x02         0x80
=================  ===========  =======

The points of an acceleration run from the lowest up. A point is not started
when a lower point already has both the chain's model and the reference
below 2e-2. A cut sweep gives its own list of points with ``--es-n0``
(``ACCURACY_POINTS`` of ``make accuracy``).

Gap
---

For each detector the Es/N0 at BER 2e-2 is interpolated linearly in
log10(BER) between the two neighbouring points whose BERs lie on either side
of 2e-2. The model gives the chain's BER at every point, and the simulator
runs the reduced build at the two points that bracket the model's crossing.
The chain's crossing is taken from the LLRs that the RTL sent at those two
points, which the testbench writes with ``+dump=FILE``, so the figure does not
rest on the model alone. The testbench also compares those packets bit for
bit with the model. The gap is the chain's crossing minus the reference's.
The report also gives the chain's crossing minus that of the column
``detector``, the loss of the detector alone, which the target does not
judge. When the chain stays above 2e-2 at every point, the simulator runs the
highest point instead, and the gap is reported as more than that point's
Es/N0 minus the reference's crossing, which fails the target.

Results
-------

The following table gives the BERs of the last run of ``make accuracy``
(reduced build, seed 1), each over 400,272 bits. The column Detector is the
floating-point detector on the chain's own detector input.

============  ==========  =========  ========  =============  ===========
Acceleration  Es/N0 (dB)  Reference  Detector  Chain (model)  Chain (RTL)
============  ==========  =========  ========  =============  ===========
0.85          15          0.0282     0.0668    0.0665
0.85          16          0.0165     0.0534    0.0534
0.85          17          0.00894    0.0428    0.0427
0.85          18          0.00496    0.0341    0.0341
0.85          19          0.00257    0.0275    0.0275
0.85          20          0.00145    0.0227    0.0227         0.0227
0.85          21          0.000590   0.0186    0.0185         0.0185
0.85          22          0.000297   0.0158    0.0155
0.85          23          0.000120   0.0135    0.0135
0.9           13          0.0368     0.0679    0.0680
0.9           14          0.0213     0.0522    0.0521
0.9           15          0.0108     0.0380    0.0381
0.9           16          0.00494    0.0267    0.0266         0.0266
0.9           17          0.00194    0.0183    0.0183         0.0183
0.9           18          0.000512   0.0125    0.0124
============  ==========  =========  ========  =============  ===========

The reference crosses 2e-2 at 15.64 dB (0.85) and 14.09 dB (0.9), and the
RTL at 20.62 dB and 16.76 dB, so the gap is 4.98 dB at 0.85 and 2.67 dB at
0.9 against the 0.3 dB limit, and the target is missed. The floating-point
detector on the chain's own input crosses at 20.64 dB and 16.76 dB, so the
fixed-point detector and LLR unit lose nothing measurable (-0.02 dB and
0.00 dB), and the whole gap lies in the front end: the adapted equalizer
stays well above the least-squares one, and the carrier phase is known only
from the pilots. At every point the simulator ran, the testbench matched the
model's 568 packets bit for bit.

The sweep takes about 45 minutes on three cores of a loaded machine and is
not part of CI. CI runs ``top_accuracy_reduced`` and
``top_accuracy_90_reduced``, one point of each acceleration at 16 dB,
compared bit for bit.

What was not run
================

The following items were not run or are not complete.

- Mutant runs use the simulator and the reduced-size tests only. Verilator
  checks only that each mutated copy still elaborates.
- m22 is not proved, for the reason in the section Not proved.
- Coverage was measured at the reduced size only, with one test a unit.
- The dispatch proof abstracts each engine as one segment at a time with a
  fixed delay. The ping-pong input queue of ``orm_bcjr_engine`` and its early
  free signal are not part of the proof, and are checked by
  ``ap_engine_free`` and ``ap_write_free`` in simulation.
- The window proof takes the branch metrics as free inputs in 0 to 511. It
  does not prove that ``orm_bcjr_bm`` saturates to 9 bits, which the
  detector tests check.
