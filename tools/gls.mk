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
gls_sources = $(foreach source,$(foreach list,$($(GLS_TEST)_FILES),$(call list_sources,$(list))),$(if $(or $(filter %_pkg.sv,$(source)),$(filter dv/%,$(source))),$(source)))
gls_incdirs = $(sort $(shell sed -n 's,^[[:space:]]*\(+incdir+[^[:space:]]*\).*,\1,p' rtl/orm_full.f))

# Cell models run without their specify blocks, so the netlist has zero
# delay like the RTL, and every register and memory word starts at X.
gls_sim_command = $(SIM) sim -f $(GLS_ROOT)/$(GLS_TEST)/files.f --top $($(GLS_TEST)_TOP) \
                  -nospecify $(addprefix +define+,$($(GLS_TEST)_DEFINES)) \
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

# Arguments: netlist
define gls_run
$(if $(GLS_TEST),,$(error No $(PNR_SIZE) test has the top tb_$(PNR_DESIGN); give GLS_TEST))
$(if $(filter $(PNR_SIZE),$(call test_size,$(GLS_TEST))),,$(error $(GLS_TEST) is not a $(PNR_SIZE) test and the netlist is))
$(shell mkdir -p $(GLS_ROOT)/$(GLS_TEST))
$(file >$(GLS_ROOT)/$(GLS_TEST)/files.f,$(subst $(space),$(newline),$(strip $(gls_incdirs) $(gls_sources) $(abspath $(1)) $(MACRO_SEARCH) $(addprefix -v$(space),$(GLS_CELLS)))))
$(file >$(GLS_ROOT)/$(GLS_TEST)/test.def,$(gls_definition))
@test -s $(1) || { echo "gls: netlist $(1) missing"; exit 1; }
@echo "gls: $(PNR_NAME) netlist $(1) in $(GLS_TEST)"
@KNOWN_FAILURES=/dev/null scripts/run_tests.sh $(GLS_ROOT) 1 $(GLS_TEST)
endef

# A known failure of the RTL run does not excuse the netlist run.
gls: $(PNR_NETLIST)
	$(call gls_run,$(PNR_NETLIST))

# The routed netlist is the one that make pnr leaves.
gls-routed:
	$(call gls_run,$(PNR_ROUTED))
