# =============================================================================
# test.mk : orm_cpr tests at both builds
# =============================================================================

# Arguments: test, build, case, extra generator options
define cpr_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_cpr
$(1)_FILES   := dv/tb_cpr/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_cpr.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case $(3) $(if $(filter reduced,$(2)),--reduced) $(4)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

# Every case but n4 has random input bubbles, and the generator checks that
# the model gives the same beats, drifts and reports without them. The reset
# case is not compared, because the reset cuts the output at a clock.
$(foreach build,full reduced,$(foreach case,n0 n2 n4 target unmatched step lowenergy streams resume reset marks clean pistep loss carrier orphan orphanreset orphanpre cut cutpre cutlong,\
  $(eval $(call cpr_test,cpr_$(case)_$(build),$(build),$(case)))))

# The marks case once more without bubbles, so that a mark lies next to a
# beat on both sides.
$(foreach build,full reduced,\
  $(eval $(call cpr_test,cpr_marks_plain_$(build),$(build),marks,--plain)))
