# =============================================================================
# synth.mk : synthesis and timing at the slow corner
# =============================================================================

SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_THREADS ?= $(JOBS)

# The run note FLOW-040 holds the cells, area and slack of the layout
# estimate, which is the figure to quote. The reports time with ideal clocks.
# Arguments: top, file list, output folder, parameters of the top
synth_command = mkdir -p $(3) && \
  echo "synth: $(1) ($(3)/synth.log)" && \
  if $(SYNTH) $(SYNTH_SCRIPT) $(1) $(2) $(SDC) $(3) $(SYNTH_THREADS) \
       '$(ASAP7_LIBS)' '$(ASAP7_DONT_USE)' '$(4)' >$(3)/synth.log 2>&1; then \
    grep -h 'FLOW-04[012]' $(3)/synth.log || true; \
    head -n 3 $(3)/timing.rpt; \
  else \
    tail -n 40 $(3)/synth.log; echo "synth: $(1) failed"; exit 1; \
  fi
