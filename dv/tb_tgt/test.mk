# =============================================================================
# test.mk : orm_tgt tests at both builds
# =============================================================================

# Arguments: test, build
define tgt_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_tgt
$(1)_FILES   := dv/tb_tgt/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_tgt.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case fixed $(if $(filter reduced,$(2)),--reduced)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

$(foreach build,full reduced,$(eval $(call tgt_test,tgt_fixed_$(build),$(build))))
