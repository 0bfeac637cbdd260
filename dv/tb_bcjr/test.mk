# =============================================================================
# test.mk : orm_bcjr tests at both builds
# =============================================================================

# Arguments: test, build, case, bubble probability
define bcjr_test
TESTS        += $(1)
$(1)_TOP     := tb_orm_bcjr
$(1)_FILES   := dv/tb_bcjr/files.f
$(1)_DEFINES := $(if $(filter reduced,$(2)),ORM_REDUCED)
$(1)_GEN     := $$(PYTHON) dv/model/gen_bcjr.py --out $$(TEST_DIR) --seed $$(SEED) \
                --build $(2) --case $(3) --gaps $(4)
$(1)_ARGS    := +dir=$$(TEST_DIR) +test=$(1)
endef

# Bubbles change only the latency, so each gaps test runs the data of the
# test without them.
$(eval $(call bcjr_test,bcjr_full,full,traffic,0))
$(eval $(call bcjr_test,bcjr_full_gaps,full,traffic,0.1))
$(eval $(call bcjr_test,bcjr_full_r1,full,r1,0))
$(eval $(call bcjr_test,bcjr_full_stress,full,stress,0.05))
$(eval $(call bcjr_test,bcjr_reduced,reduced,traffic,0))
$(eval $(call bcjr_test,bcjr_reduced_gaps,reduced,traffic,0.1))
$(eval $(call bcjr_test,bcjr_reduced_r1,reduced,r1,0))
$(eval $(call bcjr_test,bcjr_reduced_stress,reduced,stress,0.05))

# Noise-free decisions against the symbols sent, with bubbles so the decision
# follows o_valid.
$(eval $(call bcjr_test,bcjr_dec_full,full,dec,0.05))
$(eval $(call bcjr_test,bcjr_dec_reduced,reduced,dec,0.05))
