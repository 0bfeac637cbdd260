# =============================================================================
# elab.mk : elaboration check with chip rules and no latches
# =============================================================================

ELAB_FLAGS := --rules chip --no-latches

# The macro models are read as trusted declarations and stay black boxes.
ELAB_MACROS := $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))

# Arguments: file list, top
elab_command = $(SYNTH) lint --top $(2) $(ELAB_FLAGS) $(ELAB_MACROS) -f $(1)
