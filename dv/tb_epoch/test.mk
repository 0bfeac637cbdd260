# =============================================================================
# test.mk : COMMIT.epoch across a reset, reduced build
# =============================================================================

# The whole chain builds for minutes in Verilator, and this bench runs a few
# hundred beats, so it runs in the simulator only.
TESTS                   += top_epoch_reduced
top_epoch_reduced_TOP     := tb_orm_top_epoch
top_epoch_reduced_FILES   := dv/tb_epoch/files.f
top_epoch_reduced_DEFINES := ORM_REDUCED
top_epoch_reduced_GEN     := $(PYTHON) dv/model/gen_top_epoch.py --out $(TEST_DIR) \
                             --seed $(SEED) --reduced
top_epoch_reduced_ARGS    := +dir=$(TEST_DIR) +test=top_epoch_reduced
top_epoch_reduced_SIMS    := sim
