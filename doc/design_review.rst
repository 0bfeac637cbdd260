========================
Ormoc-MLSE design review
========================

1 Method
========

The plan was given, with the requirements only, to reviewers who had no part
in it. They worked concrete cases through it (operations meeting on the same
state, full queues, errors and resets in mid-operation) and recomputed its
budgets. A second reading of the plan against the requirements added the cases
of section 3. Each finding below was fixed in the plan before the RTL was
written, or is marked with the reason for no fix.

2 Findings on the plan
======================

The following table lists each finding, its failing case, its severity, the
fix and the test or run that covers it. A test named here that does not exist
yet is marked "not yet written".

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A branch metric formed as ``scale (yh^2 - 2 y yh)`` goes negative and
       saturates to zero, so with target (1, 0.5, 0.25) the noise-free sample
       5.25 ties the symbols 3 and 1.
     - critical
     - The branch metric is the true squared distance, never negative, then
       saturated.
     - ``bcjr_full_r1``, ``bcjr_reduced_r1``: noise-free outer-level segments,
       no symbol error, every LLR sign right
   * - R2
     - Candidate sums spread by (memory + 1) times the largest branch metric.
       With 10-bit branch metrics a difference of 3,069 reads as -1,027 in 12
       bits and the worse path wins.
     - critical
     - Branch metrics saturate to 9 bits, so the spread is at most 1,533.
     - Candidate-spread assertion in the engine; ``bcjr_full_stress``,
       ``bcjr_reduced_stress`` (largest spread 1,533); formal proof in the
       verification document
   * - R3
     - Forward and backward metrics wrap independently, so their 13-bit sum
       is wrong at a wrap.
     - critical
     - Both are re-referenced to a valid state (modulo difference read as
       signed) before the plain two's complement sum.
     - ``bcjr_*_stress``: forward metrics wrap in 156 of 160 segments; the
       generators check sign agreement with the floating-point max-log-MAP
   * - R4
     - Averaging absolute pilot phases across a pi/2 step damages seven
       segments and no slip is detected.
     - major
     - Residuals are smoothed modulo pi/2 against each boundary's own raw
       phase, the quadrant comes from the boundary's own pilots, outliers are
       dropped, a quadrant change is a slip.
     - ``cpr_step_full``, ``cpr_step_reduced`` (step at a boundary, inside a
       segment and just before the last pilot); top-level test not yet written
   * - R5
     - The boundary after segment 127 needs the preamble, so its segments are
       ready 8 clocks later and latency alternates or an 8-segment ring is
       overwritten.
     - major
     - Fixed read delay set by the preamble case, preamble stored in the ring,
       ring of 10 segments.
     - Ring overwrite assertion; ``cpr_n4_*`` check the same delay for every
       segment across segment 127, the preamble and segment 0
   * - R6
     - Loop updates that take effect on a clock move with input bubbles, so a
       clockless model cannot match.
     - major
     - Every update applies from segment ``k + D``; early updates are held and
       late ones asserted.
     - Every unit test has a variant with random input bubbles and identical
       results (for example ``bcjr_full_gaps``, ``frm_full_lock``,
       ``meq_fir_gaps_full``); top-level test ``top_bubbles_*``
   * - R7
     - A target or state-count change for the next superframe reaches engines
       still detecting the previous one.
     - critical
     - Epoch per segment, two banks selected by epoch, every engine latches
       its settings at its start.
     - ``bcjr_full``, ``bcjr_reduced`` (3-tap and 2-tap epochs alternate with
       the other bank rewritten in flight); ``cpr_target_*``, ``tgt_fixed_*``
   * - R8
     - A commit while verifying splits the chain between two configurations,
       and two commits in hunt wrap a 1-bit epoch.
     - major
     - Commit only at a superframe start emitted by the framer or with the
       chain empty, 2-bit epoch, the clash with a lock change defined.
     - ``csr_full``, ``csr_reduced``; formal proof in the verification
       document
   * - R9
     - After 1,000 blanked symbols the retrain took its offset and taps from
       different preambles, pilot checks failed and frame was lost, so valid
       output resumed after 3.18 superframes.
     - major
     - Pilot-check counting is frozen by segment during blanking, loss of
       signal and retrain and counts only in lock and flywheel; taps are
       acquired from the preamble of the coarse offset, with the capture
       rotated by the frequency correction.
     - Top-level recovery test not yet written
   * - R10
     - A preamble hit by noise bursts in flywheel was still used for the
       phase, the target fit and a retrain.
     - major
     - Preamble-matched flag in the tag; an unmatched preamble is left out of
       every estimate.
     - ``cpr_unmatched_*``, ``frm_*_lock`` (corrupted preamble in flywheel);
       top-level test not yet written
   * - R11
     - The pilot regressor ring was overwritten before the errors of its
       segment returned, so every tracking update used the wrong regressors.
     - major
     - The ring holds every segment until its update applies, indexed by
       segment.
     - Tracking is not built yet
   * - R12
     - An engine freed only after its read-out slips every round and collides
       after about 39 segments.
     - major
     - An engine is free when its recursions end; an assertion checks that
       every output-buffer entry is read before it is overwritten.
     - ``bcjr_full``, ``bcjr_reduced`` under continuous traffic, with the
       read-before-overwrite assertion and ``o_drop`` checked
   * - R13
     - The reduced build's latency at ``N`` = 4 exceeds 400 clocks.
     - minor
     - The limit applies to the full-size build; the reduced figure is
       reported.
     - ``top_clean_*`` measure the latency

3 Cases from the second reading
===============================

The following table lists the cases found by a second reading of the plan and
what was done with each.

.. list-table::
   :header-rows: 1
   :widths: 5 35 30 30

   * - Case
     - Failing case
     - Resolution
     - Covered by
   * - S1
     - Symbol metrics referenced to state 0 and saturated to 10 bits erase
       clear decisions when the best states lie far from state 0.
     - The four symbol metrics of a step are reduced by their minimum at full
       width and then saturated, so the best level always reads 0.
     - ``bcjr_*``: the best level of every step reads 0
   * - S2
     - An epoch that advances only on a commit cannot tell two superframes
       apart, so a solved target set is never used or is applied early.
     - The epoch counts superframes and advances at every superframe start.
     - ``frm_*`` check the epoch of every superframe; least-squares mode,
       where the case arises, is not built yet
   * - S3
     - A retrain on a damaged but matched preamble repeats its passes forever.
     - Acquisition is limited to a fixed number of passes; on failure it is
       counted and the capture is repeated on the next matched preamble.
     - ``tap_fail_full``, ``tap_fail_reduced``
   * - S4
     - Segments in flight at a lock change meet conflicting output rules, and
       marking segments in the output FIFO would change a waiting beat.
     - The tag carries ``emit``, set from the framer state at the segment's
       first beat; segments are marked invalid only before the output FIFO.
     - ``frm_*`` check ``emit`` on every beat; ``llr_*`` discard segments
       without it; top-level test not yet written
   * - S5
     - A pilot run whose known target output is zero gives a raw phase of pure
       noise that sets the quadrant of its neighbours.
     - A boundary whose known target energy is below ``cpr_energy_thr`` has no
       raw phase and takes its phase and quadrant from its neighbours.
     - ``cpr_lowenergy_full``, ``cpr_lowenergy_reduced``
   * - S6
     - Pilot reports of segments equalized with the old taps arrive after the
       retrain freeze ends and declare loss of frame.
     - The freeze applies by segment: reports of segments whose ``good`` flag
       is clear are ignored by the pilot-check and divergence counts.
     - Top-level test not yet written
