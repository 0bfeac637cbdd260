# =============================================================================
# pnr.mk : layout of one unit by the router under the stock flow
# =============================================================================

PNR_CONFIG  := syn/pnr/config.mk
PNR_TIMEOUT ?= 7200
PNR_CORES   ?= $(JOBS)

PNR_FLOW_DIR = $(abspath $(BUILD))/pnr/$(UNIT)
PNR_NETLIST  = $(BUILD)/synth/$(UNIT)/$(UNIT).v
PNR_SUMMARY  = $(PNR_FLOW_DIR)/reports/asap7/$(UNIT)/base/6_summary.rpt

# The unit is synthesized again whenever a source, the constraints or the
# synthesis script is newer than its netlist. PARAMS changes are not tracked.
SYNTH_INPUTS = $(call list_sources,rtl/orm_full.f) $(SDC) $(SYNTH_SCRIPT)

ifneq ($(UNIT),)
$(PNR_NETLIST): $(SYNTH_INPUTS)
	@$(call synth_command,$(UNIT),rtl/orm_full.f,$(BUILD)/synth/$(UNIT),$(PARAMS))
endif

# Every figure must be in the summary, with no DRC marker and no negative
# setup or hold slack at either corner.
PNR_FIGURES := period_i_clk setup_wns_WC setup_tns_WC hold_wns_WC hold_tns_WC \
               setup_wns_BC setup_tns_BC hold_wns_BC hold_tns_BC instances \
               cell_area_um2 core_area_um2 utilization_pct drc_violations

.PHONY: pnr

# The flow starts afresh each time, because a second call with a copied
# netlist would rebuild every stage anyway. MAKEFLAGS is cleared so that this
# project's variables stay out of the flow.
pnr: $(if $(UNIT),$(PNR_NETLIST))
	$(if $(UNIT),,$(error Give the module as UNIT=name))
	@rm -rf $(PNR_FLOW_DIR) && mkdir -p $(PNR_FLOW_DIR)
	@echo "pnr: $(UNIT) ($(PNR_FLOW_DIR)/flow.log)"
	@cd $(PNR_FLOW_DIR) && \
	if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	     timeout $(PNR_TIMEOUT) make -f $(FLOW_HOME)/Makefile \
	       DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(UNIT) \
	       SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) WORK_HOME=$(PNR_FLOW_DIR) \
	       OPENROAD_EXE=$$(command -v $(ROUTER)) NUM_CORES=$(PNR_CORES) \
	       >flow.log 2>&1; then \
	  tail -n 40 flow.log; echo "pnr: $(UNIT) flow failed or timed out"; exit 1; \
	fi
	@test -s $(PNR_SUMMARY) || { echo "pnr: $(UNIT) summary missing"; exit 1; }
	@cat $(PNR_SUMMARY)
	@awk -v figures="$(PNR_FIGURES)" ' \
	  BEGIN { count = split(figures, wanted, " ") } \
	  { value[$$1] = $$2 } \
	  END { \
	    for (i = 1; i <= count; i++) \
	      if (!(wanted[i] in value)) { print "pnr: missing " wanted[i]; bad = 1 } \
	    for (name in value) \
	      if (name ~ /_(wns|tns)_/ && value[name] + 0 < 0) { print "pnr: negative " name; bad = 1 } \
	    if (value["drc_violations"] != "0") { print "pnr: DRC markers left"; bad = 1 } \
	    exit bad \
	  }' $(PNR_SUMMARY) || { echo "pnr: $(UNIT) failed"; exit 1; }
	@echo "pnr: $(UNIT) passed"
