# =============================================================================
# accuracy.mk : model self-tests and accuracy measurements
# =============================================================================

ifndef ACCURACY_MK_INCLUDED
ACCURACY_MK_INCLUDED := 1

# =============================================================================
# Model self-tests
# =============================================================================

.PHONY: model-test

model-test:
	@$(PYTHON) dv/model/selftest.py

# =============================================================================
# Accuracy
# =============================================================================

# The model sweeps Es/N0 at both accelerations, and the simulator runs the
# reduced build at the two points of each that bracket BER 2e-2. The run takes
# about an hour on four cores, so CI runs top_accuracy_reduced alone.
# ACCURACY_POINTS (Es/N0 in dB) replaces the sweep by a cut one.
ACCURACY_TEST   := top_accuracy_reduced
ACCURACY_JOBS   ?= 4
ACCURACY_POINTS ?=

.PHONY: accuracy

accuracy:
	@$(PYTHON) dv/model/measure_accuracy.py run --out $(BUILD)/accuracy --reduced \
	  --jobs $(ACCURACY_JOBS) $(if $(ACCURACY_POINTS),--es-n0 $(ACCURACY_POINTS)) \
	  --run $(call shell_quote,$(call sim_command,$(ACCURACY_TEST)))

# The floor that pilot-only phase sets against the reference, floating point
# only, a few minutes.
.PHONY: accuracy-floor

accuracy-floor:
	@$(PYTHON) dv/model/phase_floor.py

endif
