# =============================================================================
# test.mk : orm_frm tests at both builds
# =============================================================================

# Arguments: test, build, case
define frm_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_frm
$(1)_FILES   := dv/tb_frm/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_frm.py --out $$(TEST_DIR) --seed $$(SEED) \
                --build $(2) --case $(3)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

# The input unit in front of the framer, with the framer's flags from it
define frm_in_test
$(call frm_test,$(1),$(2),$(3))
$(1)_FILES   := dv/tb_frm/files_in.f
$(1)_DEFINES += ORM_TB_IN_FRONT
endef

# Every case but steady has random input bubbles, and the generator checks
# that the model gives the same beats without them.
$(foreach build,full reduced,$(foreach case,lock steady lof lof_pilot pilot pilot_edge offsets,\
  $(eval $(call frm_test,frm_$(build)_$(case),$(build),$(case)))))
$(foreach build,full reduced,$(foreach case,blank_edge los_edge,\
  $(eval $(call frm_in_test,frm_$(build)_$(case),$(build),$(case)))))
