# =============================================================================
# test.mk : orm_cfo tests at both builds
# =============================================================================

# Arguments: test, build, case, extra generator options
define cfo_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_cfo
$(1)_FILES   := dv/tb_cfo/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_cfo.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case $(3) $(if $(filter reduced,$(2)),--reduced) $(4)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

# The _gaps tests drive the same beats with random bubbles and compare them
# against the same expected files.
$(foreach build,full reduced,$(foreach case,coarse fine edge,\
  $(eval $(call cfo_test,cfo_$(case)_$(build),$(build),$(case),)) \
  $(eval $(call cfo_test,cfo_$(case)_gaps_$(build),$(build),$(case),--gaps))))
