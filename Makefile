# =============================================================================
# Makefile : lint, tests, elaboration and synthesis of Ormoc-MLSE
# =============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS     += --no-print-directory

# =============================================================================
# Settings
# =============================================================================

BUILD         ?= build
JOBS          ?= $(shell nproc)
SEED          ?= 1
TEST_TIMEOUT  ?= 600
BUILD_TIMEOUT ?= 900
PYTHON        ?= python3
VERILATOR     ?= verilator
SLANG         ?= slang

TOP_MODULE   := orm_top
RTL_BUILDS   := full reduced
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_DIR    := dv/macros
MACRO_MODELS := $(sort $(wildcard $(MACRO_DIR)/*.v))
MACROS       := $(basename $(notdir $(MACRO_MODELS)))
MACRO_SEARCH := $(if $(MACRO_MODELS),-y $(MACRO_DIR) +libext+.v)

VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall $(MACRO_SEARCH)

# Verilator runs every testbench from a random start state, with every
# variable that lacks an initializer drawn from the seed. The runner compiles
# the model itself, which is what --binary would add.
VERILATOR_SIM_FLAGS := --main --exe --assert --timing -Wall \
                       --x-assign unique --x-initial unique

# Models are compiled at -O1, not at Verilator's -Os. The full-size BCJR
# testbench gives over 100 MB of C++, which took 2.4 times the compile time
# at -Os, while -O0 made its runs 2.7 times slower.
VERILATOR_MAKE_FLAGS ?= OPT_FAST=-O1 OPT_GLOBAL=-O1

# slang reports its default warning set, and every warning fails the lint.
# The macro models stand in for PDK cells and are not part of the design, so
# their warnings are not reported.
SLANG_FLAGS := -Werror \
               $(if $(MACRO_MODELS),-y $(MACRO_DIR) --libext .v \
                 --suppress-warnings $(MACRO_DIR)/)

# =============================================================================
# ASAP7 slow corner
# =============================================================================

ASAP7_DIR       ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR   := $(ASAP7_DIR)/lib/NLDM
ASAP7_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
                     asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                     asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                     asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                     asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                     asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The macros have one timing view, and their files must come after the cell
# libraries because the first library sets the time unit.
ASAP7_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACROS)))
ASAP7_LIBS       := $(ASAP7_CELL_LIBS) $(ASAP7_MACRO_LIBS)

SDC := syn/orm.sdc

# =============================================================================
# Design file lists
# =============================================================================

# Arguments: file list, read with the lists that it names by -f
list_words   = $(shell sed -e 's,//.*,,' -e 's,-f[[:space:]]\+,-f:,g' $(1))
list_sources = $(foreach word,$(call list_words,$(1)),$(if $(filter -f:%,$(word)),$(call list_sources,$(patsubst -f:%,%,$(word))),$(filter %.sv %.v,$(word))))
list_modules = $(filter-out %_pkg,$(basename $(notdir $(call list_sources,$(1)))))

# A module is instantiated where a line of another source starts with its name.
# Arguments: module, sources
module_instantiated = $(shell grep -lE '^[[:space:]]*$(1)([[:space:]]|\#|$$)' $(filter-out %/$(1).sv,$(2)))

# Arguments: file list
list_tops = $(foreach module,$(call list_modules,$(1)),$(if $(call module_instantiated,$(module),$(call list_sources,$(1))),,$(module)))

# The whole design is checked from its top once the top exists. Before that,
# every module that no other module instantiates is checked as a top.
# LINT_TOP overrides both.
design_tops = $(strip $(or $(LINT_TOP),$(if $(filter $(TOP_MODULE),$(call list_modules,$(1))),$(TOP_MODULE),$(call list_tops,$(1)))))

# =============================================================================
# Tool-specific commands
# =============================================================================

include tools/tools.mk
include tools/sim.mk
include tools/elab.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk

# =============================================================================
# Test registration
# =============================================================================

# The runner exports TEST_DIR for each test, so commands that a test.mk
# expands here keep the reference and the shell fills it in.
TEST_DIR   = $${TEST_DIR}
TESTS      :=
LONG_TESTS :=

-include $(wildcard dv/*/test.mk)

# A test that a test.mk also adds to LONG_TESTS runs only in make test-long,
# because its model takes too long for continuous integration. TESTS given
# on the command line overrides both lists.
ALL_TESTS := $(TESTS)
TESTS     := $(filter-out $(LONG_TESTS),$(TESTS))

include mk/qa.mk
include mk/accuracy.mk

# Arguments: test name
test_seed    = $(or $($(1)_SEED),$(SEED))
test_timeout = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))
shell_quote  = '$(subst ','\'',$(1))'

# A model that holds the detector engine builds it once as a hierarchical
# block instead of once per instance. Models with coverage counters stay
# flat, so the coverage data keeps its hierarchy, and so do models with the
# reach counters of dv/tb_twins, because a hierarchical block holds its own
# copy of their package and the counts inside it would not be summed with
# the others.
VERILATOR_HIER_FLAGS := --hierarchical dv/hier_blocks.vlt

# Arguments: file list
list_has_engine = $(or $(engine_in_$(1)),$(eval engine_in_$(1) := $(if $(filter %/orm_bcjr_engine.sv,$(call list_sources,$(1))),yes,no))$(engine_in_$(1)))

# Arguments: test name
verilator_hier = $(if $(and $(filter yes,$(foreach list,$($(1)_FILES),$(call list_has_engine,$(list)))), \
                            $(if $(filter --coverage%,$(VERILATOR_SIM_FLAGS)),,yes), \
                            $(if $(filter dv/tb_twins/%,$($(1)_FILES)),,yes)),$(VERILATOR_HIER_FLAGS))

verilator_build = $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(call verilator_hier,$(1)) \
                  --top-module $($(1)_TOP) $(LINT_WAIVERS) $(addprefix -f ,$($(1)_FILES)) \
                  $(addprefix +define+,$($(1)_DEFINES))
verilator_args  = +verilator+seed+$(call test_seed,$(1)) +verilator+rand+reset+2 \
                  $($(1)_ARGS)

define test_definition
TEST=$(call shell_quote,$(1))
TEST_DIR=$(call shell_quote,$(BUILD)/test/$(1))
TIMEOUT=$(call shell_quote,$(call test_timeout,$(1)))
GEN=$(call shell_quote,$($(1)_GEN))
SIM_RUN=$(call shell_quote,$(call sim_command,$(1)))
VERILATOR_BUILD=$(call shell_quote,$(call verilator_build,$(1)))
VERILATOR_MODEL=$(call shell_quote,V$($(1)_TOP))
VERILATOR_ARGS=$(call shell_quote,$(call verilator_args,$(1)))
$(if $($(1)_SIMS),RUNS=$(call shell_quote,$($(1)_SIMS)))
endef

write_test_definition = $(shell mkdir -p $(BUILD)/test/$(1))$(file >$(BUILD)/test/$(1)/test.def,$(call test_definition,$(1)))

include tools/gls.mk

# =============================================================================
# Targets
# =============================================================================

.PHONY: all help lint test test-long elab synth synth-bcjr synth-unit check-tools list-tests regs regs-check clean

all: lint test elab

help:
	@echo "make lint                               Verilator and slang on both builds"
	@echo "make test [TESTS=...]                   every registered test but the long ones, both simulators"
	@echo "make test-long                          the long whole-chain tests, outside CI"
	@echo "make mutants-ci                         mutants, failing where a killed row survives"
	@echo "make accuracy                           BER gap against the floating-point detector"
	@echo "make model-test                         self-tests of the Python model"
	@echo "make elab                               latch, loop and driver checks on both builds"
	@echo "make synth                              full-size synthesis and timing"
	@echo "make synth-bcjr                         detector array with its engine kept"
	@echo "make synth-unit UNIT=m [PARAMS='P=v']   synthesis and timing of one module"
	@echo "make pnr                                layout of every unit of the reduced build, both corners"
	@echo "make pnr UNIT=m [SIZE=reduced]          layout of one module, both corners"
	@echo "make pnr-table                          figures of the unit layouts in one table"
	@echo "make equiv [UNIT=m]                     synthesized netlist against the RTL"
	@echo "make equiv-routed [UNIT=m]              routed netlists of make pnr against the RTL"
	@echo "make equiv-units [EQ_ONLY=...]          reduced build proved piece by piece"
	@echo "make gls [UNIT=m] [GLS_TEST=t]          a test on the synthesized netlist from X"
	@echo "make gls-routed [UNIT=m] [GLS_TEST=t]   each unit's test on its routed netlist from X"
	@echo "make formal                             SymbiYosys proofs"
	@echo "make mutants                            deliberate test bugs, each on a copy"
	@echo "make coverage                           Verilator line and branch coverage"
	@echo "make coverage-report                    coverage table of runs made in parts"
	@echo "make fe-study                            front-end loss split and tracking settings, floating point"
	@echo "make list-tests                         registered tests"
	@echo "make regs                               C register header from the register table"
	@echo "make regs-check                         header and register package against the table"
	@echo "make check-tools                        tool presence and versions"
	@echo "BUILD=$(BUILD) JOBS=$(JOBS) SEED=$(SEED) TEST_TIMEOUT=$(TEST_TIMEOUT)"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: $(addprefix lint-,$(RTL_BUILDS))

lint-%: rtl/orm_%.f
	@tops="$(call design_tops,$<)"; \
	for top in $${tops:-.}; do \
	  echo "lint $*: verilator $$top"; \
	  $(VERILATOR) $(VERILATOR_LINT_FLAGS) $(LINT_WAIVERS) -f $< \
	    $$([ "$$top" = . ] || echo --top-module $$top); \
	done; \
	echo "lint $*: slang $${tops:-(no module)}"; \
	if [ -n "$$tops" ]; then \
	  $(SLANG) $(SLANG_FLAGS) -f $< $$(printf -- '--top %s ' $$tops) -q; \
	else \
	  $(SLANG) $(SLANG_FLAGS) -f $< --lint-only -q; \
	fi

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	$(if $(strip $(TESTS)),,$(error No test is registered))
	$(foreach t,$(TESTS),$(if $($(t)_TOP),,$(error Test $(t) is not registered)))
	$(foreach t,$(TESTS),$(call write_test_definition,$(t)))
	@BUILD_TIMEOUT=$(BUILD_TIMEOUT) VERILATOR_MAKE_FLAGS='$(VERILATOR_MAKE_FLAGS)' \
	  scripts/run_tests.sh $(BUILD)/test $(JOBS) $(TESTS)

test-long:
	$(if $(strip $(LONG_TESTS)),,$(error No long test is registered))
	@$(MAKE) test TESTS="$(LONG_TESTS)"

list-tests:
	@$(foreach t,$(ALL_TESTS),echo "$(t) top=$($(t)_TOP) files=$($(t)_FILES) defines=$($(t)_DEFINES)$(if $(filter $(t),$(LONG_TESTS)), long)";)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(RTL_BUILDS))

elab-%: rtl/orm_%.f
	@mkdir -p $(BUILD)/elab
	@tops="$(call design_tops,$<)"; \
	if [ -z "$$tops" ]; then echo "elab $*: no module in $<"; exit 1; fi; \
	for top in $$tops; do \
	  log=$(BUILD)/elab/$*-$$top.log; \
	  if ! $(call elab_command,$<,$$top) >$$log 2>&1; then \
	    cat $$log; echo "elab $*: $$top failed ($$log)"; exit 1; \
	  fi; \
	  echo "elab $*: $$top, $$(grep -c '^Warning' $$log) warnings ($$log)"; \
	done

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

synth:
	@$(call synth_command,$(TOP_MODULE),rtl/orm_full.f,$(BUILD)/synth/$(TOP_MODULE),,$(SYNTH_KEEP))

synth-bcjr:
	@$(call synth_command,orm_bcjr,rtl/orm_full.f,$(BUILD)/synth/orm_bcjr_array,,$(SYNTH_BCJR_KEEP))

synth-unit:
	$(if $(UNIT),,$(error Give the module as UNIT=name))
	@$(call synth_command,$(UNIT),rtl/orm_full.f,$(BUILD)/synth/$(UNIT),$(PARAMS))

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------

check-tools: check-tools-proprietary
	@for tool in $(VERILATOR) $(SLANG) yosys sby verible-verilog-format; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(VERILATOR) --version
	@$(SLANG) --version
	@yosys -V
	@$(PYTHON) --version

regs:
	$(PYTHON) scripts/gen_regs.py

regs-check:
	$(PYTHON) scripts/gen_regs.py --check

clean:
	rm -rf $(BUILD)
