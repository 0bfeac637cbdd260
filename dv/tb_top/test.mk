# =============================================================================
# test.mk : whole-chain tests at both builds
# =============================================================================

# At the full size the Verilator model of the whole chain takes over twenty
# minutes to build, so the full-size tests run in the simulator only and
# Verilator runs the same testbench at the reduced build.
#
# The model runs the fine frequency loop to a fixed point and the whole chain
# simulates for a few superframes, so these tests take longer than the default
# limit allows.
# Arguments: test, build, case
define top_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_top
$(1)_FILES   := dv/tb_top/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_top.py --out $$(TEST_DIR) --seed $$(SEED) \
                --case $(3) $(if $(filter reduced,$(2)),--reduced)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
$(1)_TIMEOUT := 1800
$(1)_SIMS    := $(if $(filter full,$(2)),sim)
endef

# clean_open is the clean case with the fine frequency loop gains at zero.
$(foreach build,full reduced,$(foreach case,clean clean_open clean_2tap tready bubbles commit reset,\
  $(eval $(call top_test,top_$(case)_$(build),$(build),$(case)))))
