# =============================================================================
# synth.mk : synthesis and timing at the slow corner
# =============================================================================

SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_READ    := tools/synth_read.tcl
SYNTH_THREADS ?= $(JOBS)

# The full size is built flat. Over 4 million cells gatesyn leaves paths
# across the border of a kept module out of its estimate, so the engine
# cannot be kept there. The run peaks near 15 GB.
SYNTH_KEEP :=

# The detector array keeps its engine, built once for its ten instances.
# Below 4 million cells the estimate then times the whole array again, paths
# across the engine's border included. The array is over that size, so those
# paths are timed with ideal clocks alone, in crossing.rpt.
SYNTH_BCJR_KEEP := orm_bcjr_engine

# The run note FLOW-040 holds the cells, area and slack of the layout
# estimate, which is the figure to quote. The reports time with ideal clocks.
# Arguments: top, file list, output folder, parameters of the top, modules
# to keep, "stages" to keep the inner stages as hints for eqcheck
synth_command = mkdir -p $(3) && \
  echo "synth: $(1) ($(3)/synth.log)" && \
  if $(SYNTH) $(SYNTH_SCRIPT) $(1) $(2) $(SDC) $(3) $(SYNTH_THREADS) \
       '$(ASAP7_LIBS)' '$(ASAP7_DONT_USE)' '$(4)' '$(5)' '$(6)' >$(3)/synth.log 2>&1; then \
    grep -h 'FLOW-04[0126]' $(3)/synth.log || true; \
    grep -v '^\#' $(3)/results.rpt; \
    head -n 3 $(3)/timing.rpt; \
    test -f $(3)/endpoints.rpt \
      && echo "failing endpoints $$(grep -c '^Endpoint' $(3)/endpoints.rpt)"; \
    grep -q 'FLOW-040' $(3)/synth.log && grep -q '^tns' $(3)/timing.rpt \
      && grep -q '^Endpoint' $(3)/timing.rpt && test -s $(3)/cells.rpt \
      && test -f $(3)/endpoints.rpt \
      || { echo "synth: $(1) reports incomplete"; exit 1; }; \
    if [ -n '$(strip $(5))' ]; then \
      echo "paths across kept borders, ideal clocks ($(3)/crossing.rpt):"; \
      head -n 4 $(3)/crossing.rpt 2>/dev/null || true; \
      grep -q '^border nets [1-9]' $(3)/crossing.rpt 2>/dev/null \
        && grep -q '^worst slack -\?[0-9]' $(3)/crossing.rpt \
        && grep -q '^tns -\?[0-9]' $(3)/crossing.rpt \
        || { echo "synth: $(1) paths across kept borders not timed"; exit 1; }; \
      if grep -q '^failing endpoints .* or more' $(3)/crossing.rpt; then \
        echo "synth: $(1) too many failing paths across kept borders for their tns"; exit 1; \
      fi; \
    elif grep 'FLOW-040' $(3)/synth.log | grep -q 'borders of modules is not known'; then \
      echo "synth: $(1) leaves paths across borders untimed"; exit 1; \
    fi; \
  else \
    tail -n 40 $(3)/synth.log; echo "synth: $(1) failed"; exit 1; \
  fi
