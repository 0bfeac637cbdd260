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
# at that size.
ifeq ($(DESIGN_NAME),orm_top)
export GPL_TIMING_DRIVEN      = 0
export GPL_ROUTABILITY_DRIVEN = 0

# The reduced top skips the optimizing pass of detailed placement, the timing
# repair after the clock tree and the repairs after global routing. Timing
# repair after the clock tree ran out of memory at 13.6 GiB at this size, and
# the layout must fit a machine of 23 GB and about two hours. Its slack is
# therefore that of placement with the clock tree added, unrepaired.
export ENABLE_DPO              = 0
export SKIP_CTS_REPAIR_TIMING  = 1
export SKIP_INCREMENTAL_REPAIR = 1
export SKIP_ANTENNA_REPAIR     = 1

# Figures after each stage, so that a run stopped later still gives them
export POST_DETAIL_PLACE_TCL   = $(dir $(DESIGN_CONFIG))summary.tcl
export POST_CTS_TCL            = $(dir $(DESIGN_CONFIG))summary.tcl
export POST_GLOBAL_ROUTE_TCL   = $(dir $(DESIGN_CONFIG))summary.tcl
endif

# =============================================================================
# Summary
# =============================================================================

export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))summary.tcl
