========================
Ormoc-MLSE design review
========================

1 Method
========

The plan was given, with the requirements only, to reviewers who had no part
in it. They worked concrete cases through it (operations meeting on the same
state, full queues, errors and resets in mid-operation) and recomputed its
budgets. A second reading of the plan against the requirements added the cases
of section 4. Each finding below was fixed in the plan before the RTL was
written, or is marked with the reason for no fix. The findings of sections 3
and 5 came up when tracking and the monitor were specified, after the rest of
the RTL was written. Those of section 6 came from a review of the front end
at its operating point, once the whole chain ran, and from a reading of the
code of that release. Section 7 holds the review of decision-directed
tracking, the phase check and the layout unit by unit, with the findings of
the code review of release 1.0. R30 of section 6 was found in the code of
that release and numbered after the third round.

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
       segment and just before the last pilot); ``top_step_reduced``,
       ``top_slip_pilot_reduced`` (errors confined to the two segments around
       the step, slip counted)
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
       the other bank rewritten in flight); ``cpr_target_*``, ``tgt_fixed_*``;
       ``tgt_ls_*`` (mode and state count changed between superframes, every
       set checked by epoch); ``top_tgt_rewrite_*`` (fixed taps rewritten
       under traffic) and ``top_tgt_mode_*`` (mode change under traffic)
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
       rotated by the frequency correction. A unit touched by blanking or
       loss of signal ends acquisition and tracking at once, and ``orm_cfo``
       takes no estimate from a touched preamble, so the retrain takes offset
       and taps from the first matched preamble after the blanking.
     - ``tap_blank_full``, ``tap_blank_reduced`` (touched units in
       acquisition and tracking); ``top_blank_*`` (1,000 blanked symbols, then
       a new rotation and offset, valid output within 0.49 superframes
       reduced and 0.70 at full size) and ``top_los_reduced``
   * - R10
     - A preamble hit by noise bursts in flywheel was still used for the
       phase, the target fit and a retrain.
     - major
     - Preamble-matched flag in the tag; an unmatched preamble is left out of
       every estimate.
     - ``cpr_unmatched_*``, ``frm_*_lock`` (corrupted preamble in flywheel);
       ``tgt_ls_*`` (a superframe with an unmatched preamble gives no fit);
       ``top_flywheel_*`` (noise bursts over a preamble in flywheel, later
       segments bit-exact and valid)
   * - R11
     - The pilot regressor ring was overwritten before the errors of its
       segment returned, so every tracking update used the wrong regressors.
     - major
     - With the ``orm_cpr`` delay as built, a report arrives 13.5 segments
       after its segment at full size. The ring has 32 slots indexed by
       segment ID, an update applies 16 segments after its segment (9
       reduced), and a slot is rewritten only 32 segments later.
     - Slot-reuse and late-update assertions in ``orm_tap``;
       ``tap_track_*`` and ``tap_track_gaps_*`` run several superframes
       of tracking with bubbles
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

3 Findings on tracking
======================

The following table lists the faults found while tracking was specified,
each with its failing case and fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Taps of 14 fraction bits lose both terms of a tracking update. With
       the reset step ``2^-20`` a typical gradient moves a tap by 0.01 of its
       least significant bit, and a leak of ``2^-12`` never moves a tap below
       0.125, so the taps freeze or drift by rounding alone.
     - major
     - Tracking keeps 33-bit accumulators with 17 more fraction bits, and the
       taps are rounded from them once, on write.
     - ``tap_track_full``, ``tap_track_reduced`` (step and leak changed by
       superframe, every written set checked)
   * - T2
     - ``orm_meq`` holds one standby set and one request. Updates one segment
       apart leave 12 clocks between the acknowledge of one swap and the
       first beat of the next segment, so an update computed when its report
       arrives would overwrite a standby set still waiting for its swap.
     - major
     - Reports wait as rotated errors in a queue of 8, and the next update is
       computed from the accumulators only after the previous one was
       written, in a 6-clock pipeline.
     - Late-update assertion in ``orm_tap`` and ``orm_meq``;
       ``tap_track_*``, ``tap_track_gaps_*``
   * - T3
     - A divergence decided when a report arrives would mark invalid the
       segment that happens to enter ``orm_meq`` at that clock, which moves
       with input bubbles, and the coarse request could reach ``orm_cfo``
       just before or just after a preamble.
     - major
     - The retrain outcome takes the place of the segment's update and
       applies at ``k + TRK_D``. The coarse request is sent when that swap is
       acknowledged, before any later preamble can reach ``orm_cfo``.
     - ``tap_diverge_*``, ``tap_retrain_*``
   * - T4
     - A request withdrawn at a touched unit leaves in the standby set
       whatever was written last, which depends on report timing, so the
       active set after a blanking is undefined for the model.
     - major
     - The initial set is written and swapped in with quality 0 at the next
       segment after every touched unit.
     - ``tap_blank_full``, ``tap_blank_reduced``
   * - T5
     - Segment IDs wrap after 512 segments, so a test of "at or after the
       acquired segment" by ID stops tracking after two superframes.
     - major
     - Membership of the tracking period follows the stream order. A ring
       slot is valid only when written while tracking is active.
     - Long tracking test, not yet written
   * - T6
     - After a divergence at segment ``k``, segments ``k + 1`` to
       ``k + TRK_D - 1`` still leave valid with the diverged taps. With
       ``TRK_D`` = 16 and the reset ``lof_pilot_run`` of 16 their failed
       pilot checks drop frame lock before the retrain marks segments
       invalid.
     - major
     - A retrain outcome holds the pilot checks of those segments from the
       framer. The monitor still counts them.
     - ``tap_diverge_*``; ``top_diverge_reduced`` and ``top_retrain_reduced``
       at the reset ``lof_pilot_run``

4 Cases from the second reading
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
       A fit of superframe ``j`` is held by its epoch bit and loaded only by
       the preamble of epoch ``j + 2``, which discards it, unless an
       acquisition came in between or it was solved after that load.
     - ``frm_*`` check the epoch of every superframe; ``tgt_ls_full``,
       ``tgt_ls_reduced`` (fitted, held and training sets over 32
       superframes, with a cut fit, a new stream and bad segments);
       ``tgt_late_full``, ``tgt_late_reduced`` (loads while the fit is
       solved, on the clock of its solve and on the clock after);
       ``top_ls3_*``, ``top_ls2_*``, ``top_ls_blank_*`` (the set of every
       superframe checked at the top level)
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
       without it; ``top_lof_*`` (a known failure: a few LLRs of one segment
       before the loss differ from the model)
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
     - ``top_latepilot_reduced`` (``lof_pilot_run`` at 1, with a matched
       training target and faster loops so that valid segments pass their
       checks)

5 Findings on the monitor
=========================

The following table lists the faults found while the monitor and its
registers were specified, each with its failing case and fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Software reads the counts and the SNR of a snapshot with several
       accesses. A close between two of them gives counts of one superframe
       and the SNR of the next.
     - major
     - A read of ``SF_SEQ`` latches the whole snapshot into a read buffer,
       and the other snapshot registers read the buffer.
     - ``csr_full``, ``csr_reduced`` (latching read on the load clock)
   * - M2
     - Segment 127 is reported 4 clocks after its last beat, when the next
       preamble has already left ``orm_cpr``. A close at the framer's
       superframe start would count reports of two superframes, and the next
       preamble's energy could fall on either side of a close.
     - major
     - A superframe closes on the report of segment 127, and a preamble is
       reported 4 clocks after its own last beat, which is at least
       ``PRE_BEATS`` clocks after the close.
     - Close-spacing and report-latency assertions in ``orm_mon`` and
       ``orm_cpr``; top-level snapshot checks
   * - M3
     - A write of 1 to ``IRQ_STATUS`` on the clock of a snapshot clears a
       threshold cause that the snapshot has just set, so the interrupt is
       lost.
     - major
     - A cause that is high on the clock of its clear leaves its bit set.
     - ``csr_full``, ``csr_reduced`` (clear and cause on one clock)

6 Findings on the front end at its operating point
===================================================

The following table lists the faults found when the equalizer adaptation,
the carrier recovery and the accuracy measurement were reviewed at the reset
values, each with its failing case, its fix and the test or run that covers
it. A test named here that does not exist yet is marked "not yet written".

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R14
     - Acquisition stopped at the first LMS pass under an absolute
       ``acq_mse_thr``, which left the 44-tap equalizer far from its optimum
       after one pass over 59 symbols, and no single threshold suits 18 dB
       and 30 dB. Passes run to convergence overfit instead: the MSE of the
       capture reads about 0.63 of the optimum while the true MSE is about
       1.6 of it.
     - major
     - A fixed number of passes with a step normalized to the capture power
       and with leakage, the same at both builds, chosen on the MSE of the
       symbols after the preamble. Success is judged on the pilot MSE of the
       segments after the acquired swap.
     - ``make convergence`` at both accelerations; ``top_blank_*`` (valid
       LLRs within three superframes); ``tap_low_full``, ``tap_low_reduced``
       (acquisition check at the lowest operating Es/N0 and noiseless);
       ``top_pilot_low_85_reduced``, ``top_pilot_low_90_reduced`` at the
       lowest operating Es/N0; ``tap_acq_*``
   * - R15
     - Boundary phases unwrapped modulo pi/2 before interpolation: with
       100 kHz and pilot noise, neighbouring boundaries differ by 8 to 10
       degrees rms, so a real 46 degree step is read as -44 degrees plus a
       quadrant. The middle of the segment is then rotated up to 45 degrees
       wrong and emitted valid, a slip is counted, and above a residual
       offset of about 4 MHz the drift to the fine loop has the wrong sign.
     - major
     - Boundary phases are unwrapped and interpolated over the full turn on
       the absolute pilots, and the drift is measured there. The pi/2
       residuals serve the smoothing only. A slip needs a step near pi/2 off
       the predicted track that the next boundary confirms.
     - ``top_run_85_reduced``, ``top_run_90_reduced`` and
       ``top_run_long_85_reduced``, ``top_run_long_90_reduced`` (no slip at
       the reset values); ``top_step_reduced``,
       ``top_slip_pilot_reduced``; ``top_offset_pos_*``,
       ``top_offset_neg_*`` at the reset values
   * - R16
     - The equalizer tracked ``train_h`` while the least-squares fit measured
       the equalizer's output, so the fit returned roughly ``train_h``, and
       one training target can't be the best at both accelerations.
     - major
     - Tracking trains toward the target in force for the segment's epoch,
       made monic. ``train_h`` serves acquisition only.
     - ``make convergence`` at both accelerations from one reset
       configuration; ``top_accuracy_reduced``,
       ``top_accuracy_90_reduced`` and ``make accuracy`` at the reset values
   * - R17
     - A commit from three taps to two, or of new fixed taps, under traffic
       leaves the equalizer on the old shape, so segments marked valid are
       decoded with a target that the signal does not follow.
     - major
     - A commit that changes the training target or the tap count starts a
       retrain at its epoch, and the segments before the acquired swap are
       marked invalid.
     - ``top_tgt_mode_*``, ``top_tgt_rewrite_*``: no valid segment decoded
       against the wrong target, bit-exact with the model; ``tap_target_*``
   * - R18
     - The regressor ring was sized at about 10 segments, but at full size a
       report arrives about 13.5 segments after the segment's first beat, so
       segment ``k + 10`` would overwrite the slot of ``k`` before its update
       reads it.
     - minor
     - The ring is sized from the report latency, the update queue and
       ``D``, 32 slots.
     - Slot-reuse assertion of ``orm_tap`` in ``tap_track_*`` and
       ``top_run_long_*``
   * - R19
     - At the reset values the pilot checks fail often enough on a clean
       channel (one known position of each polarization with the 3-tap
       target) that tests need ``lof_pilot_run`` at 0 to keep lock.
     - major
     - A check and a reset threshold that hold at the lowest operating
       Es/N0, with a real loss still declared within its bound.
     - ``top_run_*`` and ``top_pilot_low_*`` (no pilot-check loss of frame);
       ``top_lof_mid_reduced``, ``top_pilot_los_reduced`` and
       ``top_pilot_carrier_reduced`` (wrong alignment, loss of signal and
       lost carrier still declared)
   * - R20
     - An input gap longer than the carrier unit's drain threshold fills the
       queue of 8 reports of ``orm_tap`` and fires an assertion, although
       input valid may stay low for any time.
     - major
     - Every such gap has a defined outcome, and no assertion fires.
     - ``top_gap_reduced`` (a gap of four times ``IDLE_END`` in
       mid-tracking); ``tap_gap_full``, ``tap_gap_reduced``
   * - R21
     - The accuracy reference removes the true carrier phase of every
       sample. Exact phases at the pilot runs, interpolated in between,
       already cost 0.85 dB at 0.85 and 0.49 dB at 0.9 with 100 kHz, so no
       pilot-only recovery meets 0.3 dB against it. Reading the requirement
       as two detectors on the chain's own samples would hide the front end,
       and is not an acceptable reading.
     - major
     - The requirement is judged as written, and its miss is listed. The
       gap to the best pilot-only receiver, the loss of the detector alone
       and the front end's steady-state loss are reported beside it, and a
       decision-directed phase refinement is evaluated in the
       floating-point model for its gain and cost.
     - ``make accuracy``, ``make accuracy-terms``, ``make accuracy-steady``,
       ``make accuracy-floor`` and ``make dd-study`` (verification
       document, section Accuracy measurement)
   * - R30
     - A fixed target that differs from ``train_h``: acquisition trained
       toward ``train_h`` while tracking and the acquisition check used the
       fixed target made monic, so every acquisition after a commit of new
       fixed taps failed its check and retrained, and the fixed target was
       never tracked (seen in ``top_tgt_rewrite_reduced``).
     - major
     - In fixed mode acquisition trains toward the tracking target of the
       captured preamble's epoch, which is ``tgt_h`` made monic per
       dimension. Least-squares mode keeps ``train_h``, because its target
       set may still be a fit to the previous equalizer.
     - ``tap_target_full``, ``tap_target_reduced``;
       ``top_tgt_rewrite_reduced``, ``top_tgt_mode_reduced``

7 Findings on decision-directed tracking, the phase check and sign-off
======================================================================

The following table lists the faults found when the decision-directed
tracking of the equalizer, the phase test of the pilot check and the layout
of the reduced build unit by unit were reviewed, and those found in the code
review of release 1.0 (R27 to R29), each with its failing case, its fix and
the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R22
     - The hard decision taken as the largest of the four symbol metrics,
       which are costs. On a noiseless channel with target (1, 0.5, 0.25)
       and symbols (3, 3, 3), y = 5.25 and the largest metric picks -3, so
       every data error is 6.0 instead of 0. The taps are pushed away,
       divergence retrains, and the cycle repeats on a clean channel.
     - major
     - The decision is the smallest symbol metric, ties to the lower level.
     - ``bcjr_dec_full``, ``bcjr_dec_reduced`` (noiseless, every decision
       equal to the sent symbol); ``tap_dd_clean_full``,
       ``tap_dd_clean_reduced``
   * - R23
     - Leaving out the segments that the output FIFO drops makes the taps
       depend on one clock of ``TREADY``, which the clockless model can't
       know, so the ``TREADY``-low case could not be bit-exact.
     - major
     - Decisions are taken ahead of the FIFO, a segment dropped there still
       trains, and only a segment without decisions (dropped at dispatch)
       is left out.
     - ``top_tready_reduced`` bit-exact with decision-directed tracking on
   * - R24
     - A position costs 44 complex products and a full-size segment takes
       12 clocks, so 96 data positions need 352 complex multipliers, and 48
       positions on one 44-multiplier array finish after the update is due.
     - major
     - Eleven data positions and the pilot, 12 positions a segment on an
       array of 44 complex multipliers, the same at both builds.
     - Late-update assertion in every tracking test at both builds;
       ``make synth-unit UNIT=orm_tap`` before and after
   * - R25
     - One update distance for both builds: decisions return about 11.5
       segments after a segment at the reduced build while the update is
       due at about 22, so about 10 updates always wait and a queue of 8
       overflows. At full size, input that stops after a segment leaves
       about 18 updates waiting for segments that never arrive.
     - major
     - ``D_DD`` per build (28 full, 13 reduced), ring and queues sized from
       it, and the queued outcomes dropped with the tracking state at a
       stream end.
     - ``tap_dd_gap_full``, ``tap_dd_gap_reduced``, ``top_gap_reduced``;
       queue assertions in every tracking test
   * - R26
     - Checking the middle pilot against the phase of the last: a
       perpendicular outer-corner data symbol times 0.25 turns it by about
       27 degrees with no noise, so either about 1/32 of clean segments
       fail, or the threshold is too wide to see a lost carrier.
     - major
     - The phase test compares the boundary's check phase, without the
       middle pilot, with the track predicted from the boundaries before
       it, and a confirmed slip passes.
     - ``top_pilot_carrier_reduced``; ``top_pilot_low_85_reduced``,
       ``top_pilot_low_90_reduced``, ``top_pilot_low_2tap_85_reduced``,
       ``top_pilot_low_2tap_90_reduced``; ``top_lof_mid_reduced``,
       ``top_pilot_los_reduced``; ``cpr_carrier_full``,
       ``cpr_carrier_reduced``
   * - R27
     - The flat layout of the reduced top (2.2 million cells) was stopped
       by memory and by time, so no routed netlist, DRC figure or netlist
       run existed. Its input ports had -892 ps of hold slack, because a
       50 ps minimum input delay ignores the clock tree's insertion delay.
     - major
     - ``make pnr`` lays out the reduced build unit by unit from one config
       and one SDC, with port delays that model the neighbouring unit and
       the insertion delay.
     - ``make pnr``, ``make equiv-routed``, ``make gls`` (verification
       document, section Netlist checks)
   * - R28
     - The pilot check fitted the boundary phase to the position it
       checked, so it was blind to the carrier phase, and a carrier that the
       loops can't follow left garbage marked valid.
     - major
     - The phase test of R26.
     - ``top_pilot_carrier_reduced``
   * - R29
     - The whole-chain model gave a pilot check to the framer at its report
       clock, which input bubbles move in the RTL, so at full size a
       pilot-check loss of frame could stop the stream one boundary away
       from the model.
     - minor
     - The check of a segment takes effect at a stream unit fixed by the
       segment (``PCHK_UNITS`` after it), at both builds.
     - ``top_pilot_los_full``; ``frm_full_lof_pilot``,
       ``frm_reduced_lof_pilot``

