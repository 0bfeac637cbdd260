# =============================================================================
# tools.mk : names and versions of the proprietary tools
# =============================================================================

SIM    := poppy
SYNTH  := gatesyn
ROUTER := laypnr
EQUIV  := eqcheck

PROPRIETARY_TOOLS := $(SIM) $(SYNTH) $(ROUTER) $(EQUIV)

.PHONY: check-tools-proprietary

check-tools-proprietary:
	@for tool in $(PROPRIETARY_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	  $$tool --version; \
	done
