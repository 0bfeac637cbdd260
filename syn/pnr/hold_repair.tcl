# =============================================================================
# hold_repair.tcl : second hold repair after the clock tree
# =============================================================================

# The pieces of own logic have thousands of ports, and each port that a
# register drives needs a delay for the neighbour's hold check. The flow's
# repair stops at a fifth of the instances in buffers, which left hold
# violations at both corners in orm_tap's piece, so the repair runs again
# here with HOLD_BUFFER_PERCENT as its limit.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose

source [file join [file dirname [info script]] summary.tcl]
