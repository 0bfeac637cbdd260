# =============================================================================
# test.mk : orm_llr tests at both builds
# =============================================================================

# Arguments: test, build, case
define llr_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_llr
$(1)_FILES   := dv/tb_llr/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_llr.py --out $$(TEST_DIR) --seed $$(SEED) \
                --build $(2) --case $(3)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

$(eval $(call llr_test,llr_full,full,traffic))
$(eval $(call llr_test,llr_full_ready,full,ready))
$(eval $(call llr_test,llr_full_stall,full,stall))
$(eval $(call llr_test,llr_reduced,reduced,traffic))
$(eval $(call llr_test,llr_reduced_ready,reduced,ready))
$(eval $(call llr_test,llr_reduced_stall,reduced,stall))
