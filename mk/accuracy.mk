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

# The model measures the chain points of both accelerations and the
# reference over a sweep of its own, and the simulator runs the full-size
# build at the two chain points that bracket BER 2e-2. ACCURACY_CHAIN gives
# the chain points of an acceleration (for example "0.85:18,19,20
# 0.9:16,17,18") instead of the whole sweep. CI runs one point of each
# acceleration at the reduced build, top_accuracy_reduced and
# top_accuracy_90_reduced.
ACCURACY_TEST   := top_clean_full
ACCURACY_JOBS   ?= 4
ACCURACY_POINTS ?=
ACCURACY_CHAIN  ?=
ACCURACY_ARGS    = --jobs $(ACCURACY_JOBS) $(if $(ACCURACY_POINTS),--es-n0 $(ACCURACY_POINTS)) \
                   $(if $(ACCURACY_CHAIN),--chain $(ACCURACY_CHAIN))

.PHONY: accuracy

accuracy:
	@$(PYTHON) dv/model/measure_accuracy.py run --out $(BUILD)/accuracy $(ACCURACY_ARGS) \
	  --run $(call shell_quote,$(call sim_command,$(ACCURACY_TEST)))

# The loss by term from the model points of make accuracy, which it shares:
# the chain against the pilot-only reference and against the floating-point
# detector on its own detector input. No limit is judged.
.PHONY: accuracy-terms

accuracy-terms:
	@$(PYTHON) dv/model/measure_accuracy.py run --out $(BUILD)/accuracy $(ACCURACY_ARGS)

# The same terms in steady state, from the same model points: the bits are
# counted from two superframes after lock to the end of each run, and
# each point reports the superframe after lock from which the chain's BER
# over the reference's has settled.
.PHONY: accuracy-steady

accuracy-steady:
	@$(PYTHON) dv/model/measure_accuracy.py run --out $(BUILD)/accuracy --steady $(ACCURACY_ARGS)

# The floor that pilot-only phase sets against the reference, floating point
# only, a few minutes.
.PHONY: accuracy-floor

accuracy-floor:
	@$(PYTHON) dv/model/phase_floor.py

# Convergence after lock, chain model only: BER and pilot MSE by superframe
# at both accelerations, at the reference's crossing of BER 2e-2 and 6 dB
# above. CONVERGENCE_SIZE selects the build, CONVERGENCE_SET changes
# register fields (for example "mu_trk_log2=10 leak_log2=15"), and
# CONVERGENCE_JOBS sets how many curves run at once.
CONVERGENCE_SIZE        ?= reduced
CONVERGENCE_SUPERFRAMES ?= 16
CONVERGENCE_JOBS        ?= 4
CONVERGENCE_SET         ?=

.PHONY: convergence

convergence:
	@$(PYTHON) dv/model/convergence.py --out $(BUILD)/convergence/$(CONVERGENCE_SIZE) \
	  --jobs $(CONVERGENCE_JOBS) --superframes $(CONVERGENCE_SUPERFRAMES) \
	  $(if $(filter full,$(CONVERGENCE_SIZE)),--full) \
	  $(foreach item,$(CONVERGENCE_SET),--set $(item))

# Polarization rotation speed held by the equalizer's tracking at the reset
# values, tap model only, at both builds. ROTATION_RATES replaces the swept
# rates in rad/s, ROTATION_SEED draws another channel and ROTATION_JOBS sets
# how many points run at once.
ROTATION_RATES       ?=
ROTATION_SUPERFRAMES ?= 8
ROTATION_SEED        ?= 1
ROTATION_JOBS        ?= 2

.PHONY: rotation

rotation:
	@$(PYTHON) dv/model/rotation.py --out $(BUILD)/rotation --jobs $(ROTATION_JOBS) \
	  --superframes $(ROTATION_SUPERFRAMES) --seed $(ROTATION_SEED) \
	  $(if $(ROTATION_RATES),--rates $(ROTATION_RATES))

# Decision-directed phase refinement, a floating-point study: the pilot-only
# reference and, where make accuracy-terms has saved them, the chain's own
# detector input, before and after the refinement.
.PHONY: dd-study

dd-study:
	@$(PYTHON) dv/model/dd_study.py --jobs $(ACCURACY_JOBS) --points $(BUILD)/accuracy \
	  --out $(BUILD)/dd_study.txt

# Front-end study in floating point. It splits the steady-state loss into
# its equalizer and phase parts and measures decision-directed tracking and
# the boundary-phase weights, in about 15 minutes on two jobs.
FE_STUDY_JOBS ?= 2

.PHONY: fe-study

fe-study:
	@OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 $(PYTHON) dv/model/fe_study.py \
	  --jobs $(FE_STUDY_JOBS) --out $(BUILD)/fe_study

endif
