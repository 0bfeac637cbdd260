# =============================================================================
# gls.mk : a testbench on the synthesized or routed netlist from X
# =============================================================================

GLS_ROOT  = $(abspath $(BUILD))/gls/$(PNR_NAME)
GLS_CELLS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
            $(ASAP7_DIR)/verilog/stdcell/empty.v

space := $(subst ,, )

define newline


endef

# The design's first test of the same size as its netlist: a full-size unit
# test, or a reduced test of orm_top without UNIT. GLS_TEST names another.
test_size = $(if $(filter ORM_REDUCED,$($(1)_DEFINES)),reduced,full)

GLS_TEST ?= $(firstword $(foreach test,$(ALL_TESTS),$(if $(and $(filter tb_$(PNR_DESIGN),$($(test)_TOP)),$(filter $(PNR_SIZE),$(call test_size,$(test)))),$(test))))

# A netlist runs far slower than the RTL, so its own limit may be given.
GLS_TIMEOUT ?= $(call test_timeout,$(GLS_TEST))

# The testbench keeps its packages and its own files, and the netlist with
# the cell models and the macro models takes the place of every other RTL
# source.
# Bound checkers read the RTL's own signals, which a netlist does not have,
# so they are left out.
gls_sources = $(foreach source,$(foreach list,$($(GLS_TEST)_FILES),$(call list_sources,$(list))),$(if $(findstring _bind_,$(notdir $(source))),,$(if $(or $(filter %_pkg.sv,$(source)),$(filter dv/%,$(source)),$(filter $($(PNR_DESIGN)_GLS_RTL),$(source))),$(source))))

# Other units that a testbench runs beside the design stay RTL. The register
# testbench holds two monitors, one with a narrow WIDTH that no netlist of
# the monitor has.
orm_csr_GLS_RTL := rtl/mon/%
gls_incdirs = $(sort $(shell sed -n 's,^[[:space:]]*\(+incdir+[^[:space:]]*\).*,\1,p' rtl/orm_full.f))

# Cell models run without their specify blocks, so the netlist has zero
# delay like the RTL, and every register and memory word starts at X.
# ORM_NETLIST leaves out the testbench code that reads the RTL's own signals.
gls_sim_command = $(SIM) sim -f $(GLS_ROOT)/$(GLS_TEST)/files.f --top $($(GLS_TEST)_TOP) \
                  -nospecify +define+ORM_NETLIST $(addprefix +define+,$($(GLS_TEST)_DEFINES)) \
                  --seed $(call test_seed,$(GLS_TEST)) --cache $(TEST_DIR)/sim.cache \
                  $($(GLS_TEST)_ARGS)

define gls_definition
TEST=$(call shell_quote,$(GLS_TEST))
TEST_DIR=$(call shell_quote,$(GLS_ROOT)/$(GLS_TEST))
TIMEOUT=$(call shell_quote,$(GLS_TIMEOUT))
GEN=$(call shell_quote,$($(GLS_TEST)_GEN))
SIM_RUN=$(call shell_quote,$(gls_sim_command))
VERILATOR_BUILD=''
VERILATOR_MODEL=''
VERILATOR_ARGS=''
RUNS=sim
endef

.PHONY: gls gls-routed

# Arguments: netlists
define gls_run
$(if $(GLS_TEST),,$(error No $(PNR_SIZE) test has the top tb_$(PNR_DESIGN); give GLS_TEST))
$(if $(filter $(PNR_SIZE),$(call test_size,$(GLS_TEST))),,$(error $(GLS_TEST) is not a $(PNR_SIZE) test and the netlist is))
$(shell mkdir -p $(GLS_ROOT)/$(GLS_TEST))
$(file >$(GLS_ROOT)/$(GLS_TEST)/files.f,$(subst $(space),$(newline),$(strip $(gls_incdirs) $(gls_sources) $(abspath $(1)) $(MACRO_SEARCH) $(addprefix -v$(space),$(GLS_CELLS)))))
$(file >$(GLS_ROOT)/$(GLS_TEST)/test.def,$(gls_definition))
@for netlist in $(1); do test -s $$netlist || { echo "gls: netlist $$netlist missing"; exit 1; }; done
@echo "gls: $(PNR_NAME) netlist $(if $(word 2,$(1)),of $(words $(1)) parts,$(1)) in $(GLS_TEST)"
@KNOWN_FAILURES=/dev/null scripts/run_tests.sh $(GLS_ROOT) 1 $(GLS_TEST)
endef

# =============================================================================
# Reduced orm_top, assembled
# =============================================================================

# Without UNIT the netlist of the reduced orm_top is assembled from the
# netlists that make pnr lays out, one for each module of PNR_UNITS, and the
# own logic of the modules above them, each synthesized with its children as
# boxes (GLUE_MODULES in pnr.mk). The flat netlist of the whole reduced build
# is past what synthesis and the simulator handle in reasonable time.
GLS_UNITS = $(filter-out $(GLUE_UNITS),$(PNR_UNITS))

gls_unit_netlist = $(BUILD)/synth/$(1)_reduced/$(1).v

# A box with parameters takes a name of its own, so the unit's netlist is
# given that name.
GLS_RENAMED = $(BUILD)/synth/orm_top_glue_reduced/boxes_renamed.v

GLS_ASSEMBLED = $(foreach glue,$(GLUE_MODULES),$(call glue_netlist,$(glue))) \
                $(foreach unit,$(filter-out orm_reset_pipe,$(GLS_UNITS)),$(call gls_unit_netlist,$(unit))) \
                $(GLS_RENAMED)

.PHONY: gls-units

gls-units:
	@$(foreach unit,$(GLS_UNITS),$(MAKE) $(call gls_unit_netlist,$(unit)) UNIT=$(unit) \
	  SIZE=reduced PARAMS='$($(unit)_PNR_PARAMS)' &&) true

$(GLS_RENAMED): $(call glue_netlist,orm_top) gls-units
	@box=$$(grep -o 'orm_reset_pipe__[0-9a-f]*' $< | head -n 1); \
	test -n "$$box" || { echo "gls: no reset box in $<"; exit 1; }; \
	sed "s/^module orm_reset_pipe(/module $$box(/" $(call gls_unit_netlist,orm_reset_pipe) >$@

# A known failure of the RTL run does not excuse the netlist run.
ifeq ($(UNIT),)
gls: $(GLS_RENAMED) $(foreach glue,$(GLUE_MODULES),$(call glue_netlist,$(glue)))
	$(call gls_run,$(GLS_ASSEMBLED))
else
gls: $(PNR_NETLIST)
	$(call gls_run,$(PNR_NETLIST))
endif

# The routed netlist is the one that make pnr leaves. Without UNIT each unit
# of PNR_UNITS that has a reduced test of its own runs it on its layout.
unit_test = $(firstword $(foreach test,$(ALL_TESTS),$(if $(and $(filter tb_$(1),$($(test)_TOP)),$(filter reduced,$(call test_size,$(test)))),$(test))))

.PHONY: gls-routed-one

ifeq ($(UNIT),)
gls-routed:
	@failed=""; \
	$(foreach unit,$(PNR_UNITS),$(if $(call unit_test,$(unit)), \
	  $(MAKE) gls-routed-one UNIT=$(unit) SIZE=reduced PARAMS='$($(unit)_PNR_PARAMS)' \
	    || failed="$$failed $(unit)";, \
	  echo "gls-routed: $(unit) has no reduced test of its own";)) \
	if [ -n "$$failed" ]; then echo "gls-routed: failed:$$failed"; exit 1; fi
else
gls-routed: gls-routed-one
endif

gls-routed-one:
	$(call gls_run,$(PNR_ROUTED))
