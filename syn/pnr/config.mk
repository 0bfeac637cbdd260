# =============================================================================
# config.mk : ASAP7 layout settings of a unit or the reduced top
# =============================================================================

# DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME come from the make call, and
# the netlist is the design's own synthesis result.
export PLATFORM     = asap7
export SDC_FILE     = $(dir $(DESIGN_CONFIG))../orm.sdc
export FLOW_VARIANT = base

# =============================================================================
# Corners
# =============================================================================

# The memory macros have a single timing view, which serves both corners.
MACRO_NAMES := fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
               fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# Global placement of the whole reduced design, two million cells, is driven
# by wire length alone, because its timing and routability loops take hours
# at that size. Repair after placement and after routing still times it.
ifeq ($(DESIGN_NAME),orm_top)
export GPL_TIMING_DRIVEN      = 0
export GPL_ROUTABILITY_DRIVEN = 0
endif

# =============================================================================
# Summary
# =============================================================================

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))summary.tcl
