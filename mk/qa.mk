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

# Miters of a mutant row against the sources, run as make mutants runs them:
# the job reads the mutated copy from rtl/ and the sources from gold/rtl/ of a
# tree of its own, which scripts/mutants.py lays out.
FORMAL_MITERS := m12.prove m12.bmc m22.prove m22.bmc m27.valid m27.idle m27.bmc m27.cover

# One job per .sby file, or per task as file.task. The window proof of the
# add-compare-select is split by result state, because one query for all 16
# states did not finish within 20 minutes.
ACS_STATES  := 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
FORMAL_JOBS := orm_bcjr_dispatch \
               $(foreach state,$(ACS_STATES),orm_bcjr_acs.forward_$(state)) \
               $(foreach state,$(ACS_STATES),orm_bcjr_acs.backward_$(state)) \
               orm_pp_queue \
               orm_frm_sync \
               orm_csr \
               $(FORMAL_MITERS)

# CI runs every proof and every planted fault, but of the 32 window jobs only
# the states of FORMAL_CI_ACS, which include the two with planted faults, and
# none of the cover tasks, which prove nothing. make formal runs them all.
FORMAL_CI_ACS  := forward_5 backward_9
FORMAL_CI_JOBS := $(filter-out orm_bcjr_acs.% %.cover,$(FORMAL_JOBS)) \
                  $(addprefix orm_bcjr_acs.,$(FORMAL_CI_ACS))

FORMAL_DIR   = $(abspath $(BUILD))/formal
FORMAL_FAULT = formal/faults.tsv

formal_file = $(firstword $(subst ., ,$(1)))
formal_task = $(word 2,$(subst ., ,$(1)))

# The abc engine can hang when TMPDIR is long, so the runs go without it and
# take the system default.
# Arguments: job, source tree, work folder
formal_enter = $(if $(filter $(1),$(FORMAL_MITERS)),\
  $(PYTHON) scripts/mutants.py tree --id $(call formal_file,$(1)) --source $(2) --out $(3).tree \
    && cd $(3).tree,cd $(2)/formal)

define formal_run
start=$$SECONDS; \
( $(call formal_enter,$(1),$(2),$(3)) && env -u TMPDIR timeout $(FORMAL_TIMEOUT) \
    $(SBY) -f -d $(3) $(call formal_file,$(1)).sby $(call formal_task,$(1)) ) \
  >$(3).log 2>&1 && status=0 || status=$$?; \
result=$$(grep -aoE 'DONE \([A-Z]+' $(3).log | tail -1 | cut -d'(' -f2); \
[ $$status -eq 124 ] && result=TIMEOUT; \
echo "$(1) $${result:-ERROR} $$((SECONDS - start)) s"
endef

.PHONY: formal formal-ci formal-proofs formal-faults check-qa-tools

# Arguments: jobs
define formal_all
@rm -f $(FORMAL_DIR)/proofs.txt $(FORMAL_DIR)/faults.txt
@$(QA_MAKE) -k -j$(JOBS) formal-proofs formal-faults FORMAL_RUN="$(strip $(1))" \
  && status=0 || status=$$?; \
echo "formal: proofs"; cat $(FORMAL_DIR)/proofs.txt; \
echo "formal: planted faults, each must fail"; cat $(FORMAL_DIR)/faults.txt; \
proofs=$$(wc -l <$(FORMAL_DIR)/proofs.txt); \
echo "formal: $$proofs of $(words $(1)) proofs ran"; \
[ "$$proofs" -eq $(words $(1)) ] || status=1; \
exit $$status
endef

formal:
	$(call formal_all,$(FORMAL_JOBS))

formal-ci:
	$(call formal_all,$(FORMAL_CI_JOBS))

FORMAL_RUN ?= $(FORMAL_JOBS)

formal-proofs: $(addprefix formal-proof-,$(FORMAL_RUN))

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
	cp -r rtl formal $$tree/; mkdir -p $$tree/dv; cp -r dv/macros $$tree/dv/; \
	fault=$$(awk -F'\t' -v job=$* '$$1 == job' $(FORMAL_FAULT)); \
	[ -n "$$fault" ] || { echo "formal: no planted fault for $*"; exit 1; }; \
	file=$$(echo "$$fault" | cut -f2); old=$$(echo "$$fault" | cut -f3); new=$$(echo "$$fault" | cut -f4); \
	$(PYTHON) -c 'import sys, pathlib; path = pathlib.Path(sys.argv[1]); text = path.read_text(); \
	  sys.exit(f"fault text not found once in {sys.argv[1]}") if text.count(sys.argv[2]) != 1 else None; \
	  path.write_text(text.replace(sys.argv[2], sys.argv[3]))' "$$tree/$$file" "$$old" "$$new"; \
	line=$$($(call formal_run,$*,$$tree,$$tree/run)); \
	echo "$$line" >>$(FORMAL_DIR)/faults.txt; echo "formal fault: $$line"; \
	[ "$$(echo $$line | cut -d' ' -f2)" = FAIL ]

# Tools of the proofs, the equivalence jobs and the coverage merge
check-qa-tools:
	@for tool in $(SBY) yosys yosys-abc yosys-smtbmc bitwuzla yices-smt2 cvc5 eqy $(VERILATOR_COVERAGE); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(SBY) --version 2>/dev/null || true
	@$(VERILATOR_COVERAGE) --version

# =============================================================================
# Mutants
# =============================================================================

.PHONY: mutants mutants-ci mutants-draw qa-test-defs qa-mutant-lint

MUTANT_IDS  ?=
MUTANT_JOBS ?= $(JOBS)

# The rows take their stimulus from the store of make test, so a test that
# make test generated, or that another row ran, is not generated again.
MUTANT_FLAGS = --build $(BUILD)/mutants --timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS) \
               --stimulus-cache $(BUILD)/test/stimulus.cache

mutants:
	@$(PYTHON) scripts/mutants.py run $(MUTANT_FLAGS) $(if $(MUTANT_IDS),--ids '$(MUTANT_IDS)')

# Continuous integration runs the whole table, prints the counts by kind and
# result, and fails where a row does not reach its recorded result (a waived
# row must survive) or where a row is recorded as a survivor or not proved.
mutants-ci:
	@$(PYTHON) scripts/mutants.py run $(MUTANT_FLAGS) --check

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
# A constant select past the end of an array or vector is the exception.
# slang stops on it, while the language gives it a value (the default value
# on a read, nothing on a write) and the simulator runs it, so the mutant
# runs.
MUTANT_SLANG_FLAGS = -Wno-index-oob -Wno-range-oob

qa-mutant-lint:
	@$(VERILATOR) --lint-only --timing -Wno-fatal -Wno-lint -Wno-style $(MACRO_SEARCH) \
	  $(LINT_WAIVERS) --top-module $($(QA_TEST)_TOP) $(addprefix -f ,$($(QA_TEST)_FILES)) \
	  $(addprefix +define+,$($(QA_TEST)_DEFINES))
	@$(SLANG) $(filter-out -Werror,$(SLANG_FLAGS)) $(MUTANT_SLANG_FLAGS) \
	  -f rtl/orm_reduced.f --top $(TOP_MODULE) -q

# =============================================================================
# Reach of the proved assertions
# =============================================================================

# Each assertion with a formal proof is also checked in the simulator, and its
# named test must reach it: the bound counters of dv/tb_twins count the clocks
# on which its antecedent holds, and the run fails when a bit of +twins has a
# count of zero. Entries: test, counter file list, mask of orm_twin_e bits.
TWIN_TESTS := bcjr_reduced_stress:bcjr:7F \
              common_pp_queue:pp_queue:380 \
              frm_reduced_lof:frm:C00 \
              frm_reduced_pilot:frm:1400 \
              csr_reduced:csr:6000

twin_field = $(word $(2),$(subst :, ,$(1)))
twin_model = $(strip $($(1)_TOP) | $($(1)_FILES) | $($(1)_DEFINES))
twin_equal = $(and $(findstring $(1),$(2)),$(findstring $(2),$(1)))

$(foreach entry,$(TWIN_TESTS),\
  $(if $($(call twin_field,$(entry),1)_TOP),,\
    $(error Named test of the proved assertions is not registered: $(entry))))

# The counters also go into every test that builds the same model as a named
# test, so the Verilator model stays shared. They report only with +twins,
# which the named test alone gets. Pairs: test and counter file list.
TWIN_PAIRS := $(sort $(foreach entry,$(TWIN_TESTS),$(foreach test,$(ALL_TESTS),\
                $(if $(call twin_equal,$(call twin_model,$(test)),$(call twin_model,$(call twin_field,$(entry),1))),\
                  $(test):dv/tb_twins/twins_$(call twin_field,$(entry),2).f))))

$(foreach pair,$(TWIN_PAIRS),\
  $(eval $(call twin_field,$(pair),1)_FILES += $(call twin_field,$(pair),2)))
$(foreach entry,$(TWIN_TESTS),\
  $(eval $(call twin_field,$(entry),1)_ARGS += +twins=$(call twin_field,$(entry),3)))

# =============================================================================
# Coverage
# =============================================================================

# With COVERAGE=1 the Verilator models of make test count lines, branches and
# cover points, and each Verilator run writes its data beside its log. Given on
# the command line of make test, as in CI, make coverage (or coverage-ci) turns
# it on and reads that run. Alone it first runs its set in Verilator only.
COVERAGE_GOALS := $(filter coverage coverage-ci,$(MAKECMDGOALS))
COVERAGE       ?= $(if $(COVERAGE_GOALS),1,0)

# COVERAGE_BUILDS names the sizes whose models get the counters. The common
# unit tests count as reduced, because their design is the same at both sizes.
# Arguments: test name
COVERAGE_BUILDS ?= reduced full
coverage_size    = $(if $(or $(filter ORM_REDUCED,$($(1)_DEFINES)),$(filter common_%,$(1))),reduced,full)

# Tests of the reduced build, and tests whose design is the same at both sizes
# Arguments: tests
coverage_reduced = $(foreach t,$(1),$(if $(filter ORM_REDUCED,$($(t)_DEFINES)),$(t)))
coverage_shared  = $(filter common_%,$(1))

# The set of CI: the unit tests of the reduced build and the common tests, on
# the models that make test builds anyway. The whole-chain model and the two
# reduced detector models keep their plain builds, because counters would
# lengthen the longest builds of the run. The files that only those tests
# reach are listed as not measured instead of failing for want of data.
COVERAGE_CI_LEAVE     := top_% bcjr_%
COVERAGE_CI_TESTS      = $(filter-out $(COVERAGE_CI_LEAVE), \
                           $(call coverage_reduced,$(TESTS)) $(call coverage_shared,$(TESTS)))
COVERAGE_CI_UNREACHED := rtl/top/*.sv rtl/bcjr/*.sv

ifneq ($(filter coverage-ci,$(MAKECMDGOALS)),)
COVERAGE_TESTS     = $(COVERAGE_CI_TESTS)
COVERAGE_BUILDS    = reduced
COVERAGE_UNREACHED = $(COVERAGE_CI_UNREACHED)
endif

# make coverage measures every registered test that runs in Verilator, the
# long whole-chain tests included. The counters lengthen the builds, and the
# full-size detector model took over 900 s without them on a loaded machine.
COVERAGE_TESTS         ?= $(ALL_TESTS)
COVERAGE_UNREACHED     ?=
COVERAGE_BUILD_TIMEOUT ?= 3600
COVERAGE_EXCLUDE := dv/coverage_exclusions.txt
COVERAGE_TARGET  := 90
COVERAGE_DIR      = $(BUILD)/coverage
COVERAGE_SET      = $(if $(filter test,$(MAKECMDGOALS)),$(filter $(COVERAGE_TESTS),$(TESTS)),$(COVERAGE_TESTS))

# Counters can form combinational loops that Verilator's scheduler reports.
# The warning concerns speed only, and lint runs without the counters. Only
# the models of the coverage set at a counted size get them, so a test
# outside the set keeps the plain model of make test.
COVERAGE_FLAGS := --coverage-line --coverage-user -Wno-UNOPTFLAT
ifeq ($(COVERAGE),1)
VERILATOR_PLAIN_FLAGS := $(VERILATOR_SIM_FLAGS)
VERILATOR_SIM_FLAGS    = $(VERILATOR_PLAIN_FLAGS) \
                         $(if $(and $(filter $(call coverage_size,$(1)),$(COVERAGE_BUILDS)), \
                                    $(filter $(1),$(COVERAGE_SET))),$(COVERAGE_FLAGS))
export COVERAGE_DATA := 1
endif
export RUN_KINDS

.PHONY: coverage coverage-ci coverage-report

# The report alone reads the data that earlier runs left, so a long set can
# be run in parts (make coverage COVERAGE_TESTS=...) and judged as a whole.
coverage_report_command = $(PYTHON) scripts/coverage_report.py --test-root $(BUILD)/test \
  --out $(COVERAGE_DIR) --tests "$(COVERAGE_SET)" \
  --reduced "$(call coverage_reduced,$(COVERAGE_SET))" \
  --shared "$(call coverage_shared,$(COVERAGE_SET))" \
  --exclude $(COVERAGE_EXCLUDE) --target $(COVERAGE_TARGET) --builds "$(COVERAGE_BUILDS)" \
  --unreached "$(COVERAGE_UNREACHED)" --plan doc/verification.rst --registered "$(ALL_TESTS)" \
  --known-failures dv/known_failures.txt --tool $(VERILATOR_COVERAGE)

coverage coverage-ci:
ifeq ($(filter test,$(MAKECMDGOALS)),)
	@$(QA_MAKE) test COVERAGE=1 RUN_KINDS=verilator TESTS="$(COVERAGE_SET)" \
	  COVERAGE_TESTS="$(COVERAGE_SET)" COVERAGE_BUILDS="$(COVERAGE_BUILDS)" \
	  BUILD_TIMEOUT=$(COVERAGE_BUILD_TIMEOUT) || true
endif
	@$(coverage_report_command)

coverage-report:
	@$(coverage_report_command)

endif
