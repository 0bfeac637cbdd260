# =============================================================================
# test.mk : orm_tgt tests at both builds
# =============================================================================

# Arguments: test, build, case
define tgt_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_tgt
$(1)_FILES   := dv/tb_tgt/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_tgt.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case $(3) $(if $(filter reduced,$(2)),--reduced)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

# ls runs 32 superframes through the fit, unsolvable ones included, and late
# starts streams while the fit two superframes back is still being solved
$(foreach build,full reduced,$(foreach case,fixed ls late,\
  $(eval $(call tgt_test,tgt_$(case)_$(build),$(build),$(case)))))
