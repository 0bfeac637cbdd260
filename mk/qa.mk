# =============================================================================
# qa.mk : formal proofs, mutants and coverage
# =============================================================================

ifndef QA_MK_INCLUDED
QA_MK_INCLUDED := 1

SBY                ?= sby
VERILATOR_COVERAGE ?= verilator_coverage
FORMAL_TIMEOUT     ?= 1800
MUTANT_TIMEOUT     ?= 900

# Recursive calls read this file as well, whether or not the Makefile does.
QA_MAKE = $(MAKE) -f $(firstword $(MAKEFILE_LIST)) -f mk/qa.mk

# =============================================================================
# Formal proofs
# =============================================================================

# One job per .sby file, or per task as file.task. The window proof of the
# add-compare-select is split by result state, because one query for all 16
# states did not finish within 20 minutes.
ACS_STATES  := 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
FORMAL_JOBS := orm_bcjr_dispatch \
               $(foreach state,$(ACS_STATES),orm_bcjr_acs.forward_$(state)) \
               $(foreach state,$(ACS_STATES),orm_bcjr_acs.backward_$(state)) \
               orm_pp_queue \
               orm_frm_sync \
               orm_csr

FORMAL_DIR   = $(abspath $(BUILD))/formal
FORMAL_FAULT = formal/faults.tsv

formal_file = $(firstword $(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))

# The abc engine can hang when TMPDIR is long, so the runs go without it and
# take the system default.
# Arguments: job, source tree, work folder
define formal_run
start=$$SECONDS; \
( cd $(2)/formal && env -u TMPDIR timeout $(FORMAL_TIMEOUT) \
    $(SBY) -f -d $(3) $(call formal_file,$(1)).sby $(call formal_task,$(1)) ) \
  >$(3).log 2>&1 && status=0 || status=$$?; \
result=$$(grep -aoE 'DONE \([A-Z]+' $(3).log | tail -1 | cut -d'(' -f2); \
[ $$status -eq 124 ] && result=TIMEOUT; \
echo "$(1) $${result:-ERROR} $$((SECONDS - start)) s"
endef

.PHONY: formal formal-proofs formal-faults

formal:
	@rm -f $(FORMAL_DIR)/proofs.txt $(FORMAL_DIR)/faults.txt
	@$(QA_MAKE) -k formal-proofs formal-faults && status=0 || status=$$?; \
	echo "formal: proofs"; cat $(FORMAL_DIR)/proofs.txt; \
	echo "formal: planted faults, each must fail"; cat $(FORMAL_DIR)/faults.txt; \
	exit $$status

formal-proofs: $(addprefix formal-proof-,$(FORMAL_JOBS))

formal-faults: $(addprefix formal-fault-,$(shell awk -F'\t' '!/^\#/ {print $$1}' $(FORMAL_FAULT)))

# A proof passes only on PASS. UNKNOWN, ERROR and a time-out fail it.
formal-proof-%:
	@mkdir -p $(FORMAL_DIR)
	@line=$$($(call formal_run,$*,$(CURDIR),$(FORMAL_DIR)/$*)); \
	echo "$$line" >>$(FORMAL_DIR)/proofs.txt; echo "formal: $$line"; \
	[ "$$(echo $$line | cut -d' ' -f2)" = PASS ]

# Each proof is run once more on a copy of the sources with its planted fault,
# and passes here only when the fault gives a counterexample.
formal-fault-%:
	@tree=$(FORMAL_DIR)/faults/$*; rm -rf $$tree; mkdir -p $$tree; \
	cp -r rtl formal $$tree/; \
	fault=$$(awk -F'\t' -v job=$* '$$1 == job' $(FORMAL_FAULT)); \
	[ -n "$$fault" ] || { echo "formal: no planted fault for $*"; exit 1; }; \
	file=$$(echo "$$fault" | cut -f2); old=$$(echo "$$fault" | cut -f3); new=$$(echo "$$fault" | cut -f4); \
	$(PYTHON) -c 'import sys, pathlib; path = pathlib.Path(sys.argv[1]); text = path.read_text(); \
	  sys.exit(f"fault text not found once in {sys.argv[1]}") if text.count(sys.argv[2]) != 1 else None; \
	  path.write_text(text.replace(sys.argv[2], sys.argv[3]))' "$$tree/$$file" "$$old" "$$new"; \
	line=$$($(call formal_run,$*,$$tree,$$tree/run)); \
	echo "$$line" >>$(FORMAL_DIR)/faults.txt; echo "formal fault: $$line"; \
	[ "$$(echo $$line | cut -d' ' -f2)" = FAIL ]

# =============================================================================
# Mutants
# =============================================================================

.PHONY: mutants mutants-ci mutants-draw qa-test-defs qa-mutant-lint

MUTANT_IDS  ?=
MUTANT_JOBS ?= $(JOBS)

mutants:
	@$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --timeout $(MUTANT_TIMEOUT) \
	  --jobs $(MUTANT_JOBS) $(if $(MUTANT_IDS),--ids '$(MUTANT_IDS)')

# Continuous integration runs the rows recorded as killed or equivalent and
# fails where one no longer is. Survivors and waived rows are left out, since
# they can't fail the check.
mutants-ci:
	@$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --timeout $(MUTANT_TIMEOUT) \
	  --jobs $(MUTANT_JOBS) --check

# Used once to write the table; later draws add rows with --add.
mutants-draw:
	@$(PYTHON) scripts/mutants.py draw --build $(BUILD)/mutants --passing '$(MUTANT_UNITS)'

# Test definitions alone, for runs in a mutated copy
qa-test-defs:
	$(foreach t,$(TESTS),$(if $($(t)_TOP),,$(error Test $(t) is not registered)))
	$(foreach t,$(TESTS),$(call write_test_definition,$(t)))
	@true

# The mutated copy must still elaborate before its test can count: the
# test's own files in Verilator, and the reduced design in slang, whose
# errors (not its warnings) stop the mutant as they would stop make lint.
qa-mutant-lint:
	@$(VERILATOR) --lint-only --timing -Wno-fatal -Wno-lint -Wno-style $(MACRO_SEARCH) \
	  $(LINT_WAIVERS) --top-module $($(QA_TEST)_TOP) $(addprefix -f ,$($(QA_TEST)_FILES)) \
	  $(addprefix +define+,$($(QA_TEST)_DEFINES))
	@$(SLANG) $(filter-out -Werror,$(SLANG_FLAGS)) -f rtl/orm_reduced.f --top $(TOP_MODULE) -q

# =============================================================================
# Coverage
# =============================================================================

# One test of every unit at the reduced size
COVERAGE_TESTS ?= bcjr_reduced cfo_coarse_reduced cpr_n2_reduced csr_reduced \
                  frm_reduced_lock in_reduced_blank llr_reduced meq_fir_reduced \
                  tap_acq_reduced tgt_fixed_reduced top_clean_reduced common_cordic \
                  common_fifo common_pp_queue common_ram common_recip common_reset_pipe
COVERAGE_EXCLUDE := dv/coverage_exclusions.txt
COVERAGE_TARGET  := 90

COVERAGE_DIR = $(BUILD)/coverage

.PHONY: coverage coverage-runs

coverage:
	@$(QA_MAKE) -k coverage-runs || true; \
	ls $(COVERAGE_DIR)/*/coverage.dat >/dev/null 2>&1 || { echo "coverage: no data"; exit 1; }; \
	$(VERILATOR_COVERAGE) -write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/*/coverage.dat; \
	$(VERILATOR_COVERAGE) -write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat; \
	rm -rf $(COVERAGE_DIR)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat \
	  >/dev/null; \
	$(PYTHON) scripts/coverage_report.py --info $(COVERAGE_DIR)/merged.info \
	  --exclude $(COVERAGE_EXCLUDE) --target $(COVERAGE_TARGET) \
	  --out $(COVERAGE_DIR)/summary.txt && status=0 || status=$$?; \
	for test in $(COVERAGE_TESTS); do \
	  [ -f $(COVERAGE_DIR)/$$test/coverage.dat ] || echo "coverage: $$test gave no data"; \
	done; \
	exit $$status

coverage-runs: $(addprefix coverage-run-,$(COVERAGE_TESTS))

# Coverage counters can make Verilator see new combinational loops, so its
# warnings do not stop these builds. Lint runs without the counters.
coverage-run-%:
	$(if $($*_TOP),,$(error Test $* is not registered))
	@dir=$(COVERAGE_DIR)/$*; rm -rf $$dir; mkdir -p $$dir/test; \
	export TEST_DIR=$$dir/test; \
	$(if $(strip $($*_GEN)),if ! ( $($*_GEN) ) >$$dir/gen.log 2>&1; then \
	  echo "coverage: $* generation failed ($$dir/gen.log)"; exit 1; fi;) \
	if ! { $(call verilator_build,$*) --coverage-line --coverage-user -Wno-fatal -Mdir $$dir/model \
	       && $(MAKE) -C $$dir/model -f V$($*_TOP).mk $(VERILATOR_MAKE_FLAGS); } \
	     >$$dir/build.log 2>&1; then \
	  echo "coverage: $* build failed ($$dir/build.log)"; exit 1; fi; \
	if ! $$dir/model/V$($*_TOP) $(call verilator_args,$*) \
	     +verilator+coverage+file+$$dir/run.dat >$$dir/run.log 2>&1 \
	   || ! grep -q "^PASS $*" $$dir/run.log; then \
	  echo "coverage: $* failed, its data is left out ($$dir/run.log)"; exit 1; fi; \
	mv $$dir/run.dat $$dir/coverage.dat; echo "coverage: $* done"

endif
