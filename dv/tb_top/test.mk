# =============================================================================
# test.mk : whole-chain tests at both builds
# =============================================================================

# At the full size the Verilator model of the whole chain takes over twenty
# minutes to build, so the full-size tests run in the simulator only and
# Verilator runs the same testbench at the reduced build.
#
# The model runs the fine frequency loop to a fixed point and the whole chain
# simulates for a few superframes, so these tests take longer than the default
# limit allows.
# Arguments: test, build, case
define top_test
TESTS        += $(1)
TOP_TESTS    += $(1)
$(1)_TOP     := tb_orm_top
$(1)_FILES   := dv/tb_top/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_top.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case $(3) $(if $(filter reduced,$(2)),--reduced)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
$(1)_TIMEOUT := 1800
$(1)_SIMS    := $(if $(filter full,$(2)),sim)
endef

# clean_open is the clean case with the fine frequency loop gains at zero.
$(foreach build,full reduced,$(foreach case,clean clean_open clean_2tap tready bubbles commit reset,\
  $(eval $(call top_test,top_$(case)_$(build),$(build),$(case)))))

# Target cases: least squares with 3 and 2 taps at acceleration 0.85 and 0.9,
# fixed taps rewritten and a mode change under traffic, a blanked superframe
TGT_CASES := ls3_85 ls3_90 ls2_85 ls2_90 tgt_rewrite tgt_mode ls_blank
$(foreach build,full reduced,$(foreach case,$(TGT_CASES),\
  $(eval $(call top_test,top_$(case)_$(build),$(build),$(case)))))

# Acceptance corner cases, and one point of the accuracy measurement, whose
# whole sweep runs outside CI as make accuracy. The phase step and reset
# cases run at the reduced build only, which keeps CI short, and the unit
# tests cover the step at both builds.
$(foreach case,step slip_pilot offset_pos offset_neg flywheel lof reset_commit reset_acq,\
  $(eval $(call top_test,top_$(case)_reduced,reduced,$(case))))
$(foreach case,offset_pos offset_neg flywheel lof,\
  $(eval $(call top_test,top_$(case)_full,full,$(case))))
$(eval $(call top_test,top_accuracy_reduced,reduced,clean))
top_accuracy_reduced_GEN := $(PYTHON) dv/model/measure_accuracy.py gen --out $(TEST_DIR) \
                            --reduced --tau 0.85 --es-n0 16 --seed $(SEED)

# The 0.9 point runs at the reset values like the 0.85 one.
$(eval $(call top_test,top_accuracy_90_reduced,reduced,clean))
top_accuracy_90_reduced_GEN := $(PYTHON) dv/model/measure_accuracy.py gen --out $(TEST_DIR) \
                               --reduced --tau 0.9 --es-n0 16 --seed $(SEED)

# Equalizer tracking and recovery: a drifting rotation, 1,000 blanked symbols
# and a loss of signal each followed by a new rotation and offset, CTRL.retrain
# under traffic, a divergence-driven retrain, and the blanking case with
# lof_pilot_run = 1. The generator prints the recovery in superframes from
# the expected packets, which the bench checks bit-exact with TUSER, and exits
# with status 1 above three. The drift case exits with status 1 with the
# tracking step at its smallest (--set mu_trk_log2=15 --set leak_log2=0),
# because held taps fail their pilot checks. The longer scenarios run at the
# reduced build only, and drift and blank also at full size.
$(foreach case,drift blank los retrain diverge latepilot,\
  $(eval $(call top_test,top_$(case)_reduced,reduced,$(case))))
$(foreach case,drift blank,\
  $(eval $(call top_test,top_$(case)_full,full,$(case))))

# Dark runs of 300 to 600 symbols on a locked, tracked line at 40 dB, each
# from the last beats of a segment or a preamble, so that the run reaches
# blank_run only in a later unit. The generator exits with status 1 when a
# segment that holds a dark symbol of such a run leaves valid, when a valid
# segment has a quarter of its bits wrong, when no valid segment comes
# between two runs or when a run ends the frame, all judged against the
# channel's own record. The lof1 twin sets lof_pilot_run to 1, so a single
# failed check of a segment that leaves valid would end the frame.
$(foreach build,full reduced,\
  $(eval $(call top_test,top_blank_edge_$(build),$(build),blank_edge)))
$(eval $(call top_test,top_blank_edge_lof1_reduced,reduced,blank_edge_lof1))

# Operating point, every case at the reset values: clean runs at acceleration
# 0.85 and 0.9 (run_long_* over 22 superframes), the pilot check at the
# Es/N0 where the detector reaches BER 2e-2, an input gap of four times
# IDLE_END in mid-tracking, a stream stopped in verify and found again in tag
# order, and three losses that the pilot checks must turn into a loss of frame
# within four times the mean run time that the framing specification gives
# for the measured failure rate: a wrong alignment in mid-
# superframe (lof_mid, whose cut superframe the monitor closes), a signal
# buried in unflagged noise and a lost carrier. In los_silence the input goes
# dark in mid-superframe and then stops, and the snapshot registers read at
# the end of the silence must hold the superframe that the loss cut. The
# clean runs read the counters and STATUS at the end, and the generator exits
# with status 1 when the model shows a slip, a loss of frame, a divergence or
# a retrain.
RUN_CASES := run_85 run_90 run_long_85 run_long_90 pilot_low_85 pilot_low_90 pilot_low_2tap_85 \
             pilot_low_2tap_90 gap verify_stop \
             lof_mid pilot_los pilot_carrier los_silence
$(foreach case,$(RUN_CASES),$(eval $(call top_test,top_$(case)_reduced,reduced,$(case))))
top_run_long_85_reduced_TIMEOUT := 3600
top_run_long_90_reduced_TIMEOUT := 3600

# Loops and ring of the carrier unit at the top level, both at the reset
# values but for the gains of one superframe. idle_edges stops the input in
# lock so that link D idles at the edges of a segment, of a preamble and
# inside units, each long enough to end the carrier stream and finish its
# drain while the framer holds its stream, then again inside a unit while
# orphans wait in the ring, and once for less than IDLE_END. cfo_ramp steps
# the carrier frequency, ramps it over a superframe and steps it back, with
# the fine loop gains raised by a commit under traffic and TREADY random and
# then held low. The generator exits with status 1 when the carrier unit's
# streams, drains and orphans differ from the plan, or when the loop loses
# lock, slips or ends more than 1 MHz off. Each took about one CPU-minute to
# generate and 45 CPU-seconds in the simulator on a loaded machine, so both
# run in CI.
$(foreach case,idle_edges cfo_ramp,$(eval $(call top_test,top_$(case)_reduced,reduced,$(case))))

# cut stops the input in lock for a little longer than IDLE_END inside four
# segments and two preambles, so that it resumes while the carrier unit's
# drain is under way. Five of these units are cut short and the drain
# completes the sixth. The generator exits with status 1 when the carrier
# unit's cut units, streams, drains and orphans differ from those that the
# carrier specification gives for these gaps.
$(eval $(call top_test,top_cut_reduced,reduced,cut))

# Pilot checks that pause for half the framer's unit span or more. In
# retrain_gap the report that takes CTRL.retrain is followed by a lost
# preamble at the reduced build, and flywheel_gap blanks the input for more
# than a superframe while the framer holds its stream. In cut_relock and
# cut_random, at lof_pilot_run = 1, a failed pilot check ends the stream in
# superframe 5 and the next run starts at once. At both sizes the load of the
# new run's first superframe must then discard the fit of superframe 4, which
# is still being solved. cut_random puts random data ahead of the new run, of
# a length that brings that load onto the clock on which the fit is solved,
# and is registered at the reduced build only. The generator exits with
# status 1 when the pause, the retrain, the stream ends or the fit of that
# load differ from this plan.
$(foreach build,full reduced,$(foreach case,retrain_gap flywheel_gap cut_relock,\
  $(eval $(call top_test,top_$(case)_$(build),$(build),$(case)))))
$(eval $(call top_test,top_cut_random_reduced,reduced,cut_random))

# Acquisition at every eighth of a turn of carrier phase, on a clean line
# whose response is the reset training target. The generator exits with
# status 1 when the first superframe emitted with valid segments has a BER
# of 1e-3 or more from the LLR signs. Each phase is a test of its own,
# because the testbench takes one reset. A generation took 21 to 29
# CPU-seconds reduced and 12 to 14 at full size on a loaded machine. Only
# 135, 180 and 225 degrees fail without the turn of the initial set, so those
# reduced phases and 180 degrees at full size run in CI, and the others in
# make test-long.
PHASES := 0 45 90 135 180 225 270 315
# Arguments: test, build, phase in degrees
define phase_test
$(call top_test,$(1),$(2),phase)
$(1)_GEN     := $$(PYTHON) dv/model/gen_top_phase.py --out $$(TEST_DIR) --seed $$(SEED) \
                --phase $(3) $(if $(filter reduced,$(2)),--reduced)
endef
$(foreach build,reduced full,$(foreach phase,$(PHASES),\
  $(eval $(call phase_test,top_phase_$(phase)_$(build),$(build),$(phase)))))

# The same line behind a fixed polarization rotation with a retardance near
# half a turn, which leaves the two polarizations' phases that far apart,
# under the same BER limit. The line passes diag(exp(j d/2), exp(-j d/2))
# times the rotation by t at azimuth f, then the carrier phase. With one
# initial angle common to both polarizations, d = 178, 180 and 194 failed at
# both sizes, 166 and 186 at full size only, and 172 passed at both. The d =
# 180 cases run in CI and the others in make test-long.
# Rotation t, azimuth f and carrier phase in degrees, by retardance
#          t    f     phase
RET_166 := 20   30    300
RET_172 := 10   120   45
RET_178 := 5    200   90
RET_180 := 15   60    135
RET_186 := 25   250   210
RET_194 := 30   330   0
RETARDANCES := 166 172 178 180 186 194
# Arguments: test, build, retardance in degrees
define retardance_test
$(call top_test,$(1),$(2),phase)
$(1)_GEN     := $$(PYTHON) dv/model/gen_top_phase.py --out $$(TEST_DIR) --seed $$(SEED) \
                --retardance $(3) --rotation $(word 1,$(RET_$(3))) \
                --azimuth $(word 2,$(RET_$(3))) --phase $(word 3,$(RET_$(3))) \
                $(if $(filter reduced,$(2)),--reduced)
endef
$(foreach build,reduced full,$(foreach retardance,$(RETARDANCES),\
  $(eval $(call retardance_test,top_phase_ret$(retardance)_$(build),$(build),$(retardance)))))

# The pilot_low_2tap cases run the pilot check at the same Es/N0 with the
# 2-tap target, which changes tgt_three_tap, train_three_tap and train_h and
# no other reset value. The framer applies a pilot check at a unit fixed by
# its segment, so a pilot-check loss of frame must stop the stream at the
# same boundary in the model and the RTL at full size too, where a report
# lands closest to that unit. pilot_los_full is that case, and it runs in CI
# (about two minutes of CPU for its generation and half a minute in the
# simulator, measured on a loaded machine).
$(eval $(call top_test,top_pilot_los_full,full,pilot_los))

# Continuous integration runs the whole-chain tests below. Measured on a
# loaded machine, generating a reduced case takes 30 s to 1.5 min of CPU
# time, and a run under two minutes in the simulator and under half a minute
# in Verilator. The short clean runs at both accelerations, the pilot check at
# the lowest Es/N0 of 0.9, the loss of frame in mid-superframe, the stream
# stopped in verify and the long input gap are in CI because each checks a
# rule of the operating point that no other CI test reaches. To keep the set
# near 25 tests, top_clean_reduced (run_90 runs the same channel longer and
# reads the counters), top_clean_open_reduced, top_reset_acq_reduced and
# top_drift_reduced moved to make test-long. The other whole-chain tests,
# every full-size one but top_clean_full and top_pilot_los_full among them,
# run there too. The dark-run, pause and relock cases are the exception at
# both sizes, because each takes at most 90 CPU-seconds to generate and
# under a minute in either simulator. The CI
# run has not been timed with this set. By CPU time it adds about half an
# hour of CPU to the 121 minutes of the last timed run, most of it in
# lof_mid, whose model runs the whole chain twice because the pilot checks
# end its first stream.
TOP_CI_TESTS := top_clean_full top_tready_reduced top_bubbles_reduced \
                top_commit_reduced top_reset_reduced top_clean_2tap_reduced \
                top_ls3_85_reduced top_tgt_mode_reduced \
                top_tgt_rewrite_reduced top_step_reduced top_lof_reduced \
                top_flywheel_reduced top_offset_pos_reduced top_offset_neg_reduced \
                top_reset_commit_reduced top_accuracy_reduced \
                top_accuracy_90_reduced top_blank_reduced top_los_reduced \
                top_retrain_reduced top_diverge_reduced \
                top_run_85_reduced top_run_90_reduced top_pilot_low_90_reduced \
                top_lof_mid_reduced top_verify_stop_reduced top_gap_reduced top_pilot_los_full \
                top_los_silence_reduced top_idle_edges_reduced top_cfo_ramp_reduced \
                top_cut_reduced top_blank_edge_full top_blank_edge_reduced \
                top_blank_edge_lof1_reduced top_retrain_gap_reduced top_retrain_gap_full \
                top_flywheel_gap_reduced top_flywheel_gap_full top_cut_relock_reduced \
                top_cut_relock_full top_cut_random_reduced top_phase_135_reduced \
                top_phase_180_reduced top_phase_225_reduced top_phase_180_full \
                top_phase_ret180_reduced top_phase_ret180_full
LONG_TESTS   += $(filter-out $(TOP_CI_TESTS),$(TOP_TESTS))
