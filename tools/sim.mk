# =============================================================================
# sim.mk : simulator command of the test runner
# =============================================================================

# Assertions are on by default. The cache keeps the compiled image of a test
# between runs and is rebuilt when a source changes.
# Arguments: test name
sim_command = $(SIM) sim $(addprefix -f ,$($(1)_FILES)) \
              $(addprefix +define+,$($(1)_DEFINES)) --top $($(1)_TOP) \
              --seed $(call test_seed,$(1)) --cache $(TEST_DIR)/sim.cache \
              $($(1)_ARGS)
