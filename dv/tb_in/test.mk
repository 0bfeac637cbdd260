# =============================================================================
# test.mk : orm_in tests at both builds
# =============================================================================

# Arguments: test, build, case
define in_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_in
$(1)_FILES   := dv/tb_in/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_in.py --out $$(TEST_DIR) --seed $$(SEED) \
                --build $(2) --case $(3)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

$(foreach build,full reduced,$(foreach case,windows los blank runs los_back,\
  $(eval $(call in_test,in_$(build)_$(case),$(build),$(case)))))
