# =============================================================================
# test.mk : register unit and monitor tests at both builds
# =============================================================================

# Arguments: test, build
define csr_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_csr
$(1)_FILES   := dv/tb_csr/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_csr.py --out $$(TEST_DIR) --seed $$(SEED) --build $(2)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

$(eval $(call csr_test,csr_full,full))
$(eval $(call csr_test,csr_reduced,reduced))
