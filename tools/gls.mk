# =============================================================================
# gls.mk : unit testbench on the synthesized netlist from X
# =============================================================================

GLS_ROOT  = $(abspath $(BUILD))/gls
GLS_CELLS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
            $(ASAP7_DIR)/verilog/stdcell/empty.v

space := $(subst ,, )

define newline


endef

# The unit's first full-size test, because make synth-unit builds the full
# size. GLS_TEST names another.
GLS_TEST ?= $(firstword $(foreach test,$(ALL_TESTS),$(if $(and $(filter tb_$(UNIT),$($(test)_TOP)),$(if $(filter ORM_REDUCED,$($(test)_DEFINES)),,yes)),$(test))))

# The testbench keeps its packages and its own files, and the netlist with
# the cell models takes the place of every other RTL source.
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
TIMEOUT=$(call shell_quote,$(call test_timeout,$(GLS_TEST)))
GEN=$(call shell_quote,$($(GLS_TEST)_GEN))
SIM_RUN=$(call shell_quote,$(gls_sim_command))
VERILATOR_BUILD=''
VERILATOR_MODEL=''
VERILATOR_ARGS=''
RUNS=sim
endef

.PHONY: gls

# A known failure of the RTL run does not excuse the netlist run.
gls: $(if $(and $(UNIT),$(GLS_TEST)),$(PNR_NETLIST))
	$(if $(UNIT),,$(error Give the module as UNIT=name))
	$(if $(GLS_TEST),,$(error No full-size test has the top tb_$(UNIT); give GLS_TEST))
	$(if $(filter ORM_REDUCED,$($(GLS_TEST)_DEFINES)),$(error $(GLS_TEST) is a reduced test and the netlist is full size))
	$(shell mkdir -p $(GLS_ROOT)/$(GLS_TEST))
	$(file >$(GLS_ROOT)/$(GLS_TEST)/files.f,$(subst $(space),$(newline),$(strip $(gls_incdirs) $(gls_sources) $(abspath $(PNR_NETLIST)) $(addprefix -v$(space),$(GLS_CELLS)))))
	$(file >$(GLS_ROOT)/$(GLS_TEST)/test.def,$(gls_definition))
	@echo "gls: $(UNIT) netlist in $(GLS_TEST)"
	@KNOWN_FAILURES=/dev/null scripts/run_tests.sh $(GLS_ROOT) 1 $(GLS_TEST)
