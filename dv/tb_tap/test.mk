# =============================================================================
# test.mk : orm_tap acquisition and tracking tests at both builds
# =============================================================================

# Arguments: test, build, case, extra generator options
define tap_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_tap
$(1)_FILES   := dv/tb_tap/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_tap.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case $(3) $(if $(filter reduced,$(2)),--reduced) $(4)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

# The _gaps tests drive the same beats with random bubbles and compare them
# against the same expected files.
$(foreach build,full reduced,$(foreach case,acq fail,\
  $(eval $(call tap_test,tap_$(case)_$(build),$(build),$(case),)) \
  $(eval $(call tap_test,tap_$(case)_gaps_$(build),$(build),$(case),--gaps))))

# Tracking: a drifting rotation with the step and leak changed by superframe,
# divergence after a rotation jump, CTRL.retrain, and units touched by
# blanking. The generator stands in for the carrier recovery's reports.
# The fail case acquires with too small a step, so the pilot check fails.
$(foreach build,full reduced,$(foreach case,track diverge retrain blank,\
  $(eval $(call tap_test,tap_$(case)_$(build),$(build),$(case),))) \
  $(eval $(call tap_test,tap_track_gaps_$(build),$(build),track,--gaps)))

# A touched segment stops the first pass, one stream for every clock of the
# pass, before a last stream acquires.
$(foreach build,full reduced,$(eval $(call tap_test,tap_stop_$(build),$(build),stop,)))

# Acquisition checked on the pilots at the lowest operating Es/N0 and on a
# noiseless channel, commits that change the target, an idle gap longer than
# the carrier unit's drain threshold, and tracking toward fitted targets.
$(foreach build,full reduced,$(foreach case,low target gap monic,\
  $(eval $(call tap_test,tap_$(case)_$(build),$(build),$(case),))))

# Fixed target mode: acquisition toward tgt_h made monic per dimension, with
# train_h left at another shape, at three taps and at two, then tracking; and
# a commit of new fixed taps in tracking that retrains toward them. Both are
# unit tests and run in CI.
$(foreach build,full reduced,$(foreach case,fixed refix,\
  $(eval $(call tap_test,tap_$(case)_$(build),$(build),$(case),))))

# A commit that changes only the training target in fixed mode starts no
# retrain, and tracking goes on.
$(foreach build,full reduced,$(eval $(call tap_test,tap_fixtrain_$(build),$(build),fixtrain,)))

# Decision-directed tracking: planted decision errors; invalid, slipped and
# retrained segments and a segment without decisions; an input gap with the
# updates waiting for their segments; and a noiseless channel, on which the
# generator checks in the model that every decision entering a data error in
# the last two superframes is the symbol sent.
$(foreach build,full reduced,\
  $(eval $(call tap_test,tap_dd_$(build),$(build),dd,)) \
  $(foreach case,skip gap clean,\
    $(eval $(call tap_test,tap_dd_$(case)_$(build),$(build),dd$(case),))))

# A line shaped by the reset training target at 30 dB per sample, at a carrier
# phase of 162 degrees; the generator also runs the model alone at every eighth
# of a turn and checks that the acquired MSE does not depend on the phase.
$(foreach build,full reduced,$(eval $(call tap_test,tap_phase_$(build),$(build),phase,)))

# The phase line again, once behind a polarization rotation whose retardance
# leaves the two polarizations' phases 172 degrees apart, and once each with
# the Y and with the X polarization silent, so that the initial set is
# turned by two different angles and a silent polarization keeps its initial
# centre tap. The generator exits with status 1 when the model's angles are
# not the retardance apart, or when a silent polarization correlates or the
# live one's angle lies near 0.
$(foreach build,full reduced,$(eval $(call tap_test,tap_retardance_$(build),$(build),retardance,)))
