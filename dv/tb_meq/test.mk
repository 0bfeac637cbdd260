# =============================================================================
# test.mk : orm_meq tests at both builds
# =============================================================================

# Arguments: test, build, case, extra generator options
define meq_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_meq
$(1)_FILES   := dv/tb_meq/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_meq.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case $(3) $(if $(filter reduced,$(2)),--reduced) $(4)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

# The _gaps tests drive the same beats with random bubbles and compare them
# against the same expected files.
$(foreach build,full reduced,\
  $(eval $(call meq_test,meq_fir_$(build),$(build),fir,)) \
  $(eval $(call meq_test,meq_fir_gaps_$(build),$(build),fir,--gaps)))
