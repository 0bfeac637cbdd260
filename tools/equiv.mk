# =============================================================================
# equiv.mk : equivalence of a design's netlists with the RTL
# =============================================================================

EQ_BUDGET  ?= 3600
EQ_THREADS ?= 2

comma := ,
space := $(subst ,, )

EQ_LIBRARIES = $(subst $(space),$(comma) ,$(foreach library,$(ASAP7_LIBS),'$(library)'))

# The checker refuses inputs in its working folder and paths through links,
# so each run works in a real folder with its inputs in in/ below it. The
# stages that synthesis left beside its netlist are passed on as hints, also
# for the routed netlist that the layout made of it.
# A piece of own logic is checked as its module with the children boxed,
# against the reference of the module with the same boxes. Its cells are
# written into the wrapper in place of the instance, under their own names,
# because the checker prefixes the registers of an instance with its path and
# the hints of the module's synthesis then match none of them.
# Where the reference warns of a read that can pass the end of an array
# (SV-276), its x may take any value, because the RTL gives that read no value
# and synthesis picks one. Under golden_x: free such a check gives no answer.
EQ_TOP          = $(or $(PNR_GLUE),$(PNR_DESIGN))
EQ_REF_OPTIONS  = $(if $(PNR_GLUE),--boxes-by-parameters $(addprefix --blackbox ,$($(PNR_GLUE)_GLUE_BOXES)))

# Arguments: netlist of the piece, run folder
define eq_inline
$(SYNTH) json $(addprefix --lib ,$(ASAP7_LIBS)) --top $(PNR_DESIGN) -o $(2)/piece.json $(1) \
  >$(2)/piece.log 2>&1 || { tail -n 20 $(2)/piece.log; echo "equiv: json of $(PNR_DESIGN) failed"; exit 1; }; \
$(PYTHON) tools/glue_piece.py --json $(dir $(PNR_NETLIST))$(PNR_GLUE).json --top $(PNR_GLUE) \
  --name $(PNR_DESIGN) --inline $(2)/piece.json --flat $(2)/in/net.v
endef

# Arguments: module, netlists, run folder, folder of the synthesized netlist
define eq_command
rm -rf $(3); mkdir -p $(3)/in; \
echo "equiv: $(1), $(2) ($(3)/eqcheck.log)"; \
for netlist in $(2); do test -s $$netlist || { echo "equiv: $(1) netlist $$netlist missing"; exit 1; }; done; \
$(if $(PNR_GLUE),$(call eq_inline,$(2),$(3)),cat $(2) >$(3)/in/net.v); \
if [ -d $(4)/stages ]; then cp -r $(4)/stages $(3)/in/stages; fi; \
$(SYNTH) ref --top $(1) $(addprefix --lib ,$(ASAP7_LIBS)) -f $(PNR_LIST) $(EQ_REF_OPTIONS) \
  $(addprefix -G ,$(PARAMS)) -o $(3)/in/ref.v --findings $(3)/in/ref.findings \
  >$(3)/ref.log 2>&1 || { tail -n 20 $(3)/ref.log; echo "equiv: $(1) reference failed"; exit 1; }; \
{ \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(EQ_LIBRARIES)]"; \
  echo "mode: replace"; \
  if grep -q 'SV-276' $(3)/ref.log; then echo "golden_x: dont_care"; else echo "golden_x: free"; fi; \
  echo "coarse_cells: true"; \
  echo "clock: ['i_clk']"; \
  echo "budget_wall_s: $(EQ_BUDGET)"; \
  echo "threads: $(EQ_THREADS)"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'detail.log'"; \
  if [ -d $(3)/in/stages ]; then echo "hints: ['in/stages']"; fi; \
} >$(3)/job.yaml; \
cd $(3); \
status=0; \
timeout $$(( $(EQ_BUDGET) + 300 )) $(EQUIV) --config job.yaml >eqcheck.log 2>&1 || status=$$?; \
grep -h 'Verdict' eqcheck.log || true; \
if [ $$status -ne 0 ]; then \
  tail -n 20 eqcheck.log; echo "equiv: $(1) failed with status $$status"; exit 1; \
fi; \
echo "equiv: $(1) passed"
endef

.PHONY: equiv equiv-routed equiv-routed-one

# Without UNIT the synthesized netlist of the reduced orm_top is checked.
equiv: $(PNR_NETLIST)
	@$(call eq_command,$(EQ_TOP),$(PNR_NETLIST),$(abspath $(BUILD))/eqcheck/$(PNR_NAME)/synth,$(dir $(PNR_NETLIST)))

# The routed netlist is the one that make pnr leaves, and the check fails
# when there is none. Without UNIT every layout of PNR_UNITS is checked, and
# the target fails when any of them does.
ifeq ($(UNIT),)
equiv-routed:
	@failed=""; \
	$(foreach unit,$(PNR_UNITS),$(MAKE) equiv-routed-one UNIT=$(unit) SIZE=reduced \
	  PARAMS='$($(unit)_PNR_PARAMS)' || failed="$$failed $(unit)";) \
	if [ -n "$$failed" ]; then echo "equiv-routed: failed:$$failed"; exit 1; fi; \
	echo "equiv-routed: every layout of the reduced build passed"
else
equiv-routed: equiv-routed-one
endif

equiv-routed-one:
	@$(call eq_command,$(EQ_TOP),$(PNR_ROUTED),$(abspath $(BUILD))/eqcheck/$(PNR_NAME)/routed,$(dir $(PNR_NETLIST)))

# =============================================================================
# Piece by piece
# =============================================================================

# The whole reduced orm_top gives the checker no answer, so equiv-units
# proves it in pieces. Each module of EQ_SPLIT is checked with its
# submodules as boxes compared at their pins, and each submodule, once for
# every set of parameters that the reduced build gives it, is a piece of its
# own. Other modules are checked whole. A proof is kept while the digest of
# its inputs stays the same, and EQ_AGAIN proves every piece anew. EQ_ONLY
# picks pieces, and those below them, by name or module. Every piece checked
# without a proof fails the target.
EQ_SPLIT        ?= orm_top orm_frm orm_meq orm_cpr orm_tap orm_tap_pass orm_tap_track \
                   orm_bcjr orm_bcjr_engine orm_bcjr_dim orm_bcjr_rec
EQ_PIECE_BUDGET ?= 1200
EQ_PIECE_MEMORY ?= 4
EQ_PIECE_THREADS ?= 1
EQ_ONLY         ?=
EQ_AGAIN        ?=
EQ_PLAN         ?=

.PHONY: equiv-units

equiv-units:
	@$(PYTHON) tools/equiv_pieces.py --top $(TOP_MODULE) --file-list rtl/orm_reduced.f \
	  --sdc $(SDC) --root $(BUILD)/eqcheck/pieces --libraries '$(ASAP7_LIBS)' \
	  --dont-use '$(ASAP7_DONT_USE)' --macro-dir $(MACRO_DIR) --split '$(EQ_SPLIT)' \
	  --only '$(EQ_ONLY)' --jobs $(JOBS) --budget $(EQ_PIECE_BUDGET) \
	  --memory $(EQ_PIECE_MEMORY) --threads $(EQ_PIECE_THREADS) $(if $(EQ_AGAIN),--again) $(if $(EQ_PLAN),--plan)
