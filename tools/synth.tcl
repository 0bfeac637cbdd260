# =============================================================================
# synth.tcl : synthesis of one top with timing and area reports
# =============================================================================

lassign $argv top file_list sdc out_dir threads libraries dont_use parameters kept stages

source [file join [file dirname [info script]] synth_read.tcl]

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------

lassign [read_inputs $libraries $dont_use $file_list $parameters] options files
read_rtl -top $top {*}$options {*}$files

# Kept modules are built and timed once, and every instance reuses the result.
if {[llength $kept] > 0} {
  set_keep_hierarchy -ports {*}$kept
}

set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------

# The stages guide the equivalence checks of a netlist that is laid out.
# They leave the netlist as it is.
if {$stages eq "stages"} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

# The path reports come last because they take the most memory.
report_worst_slack > $out_dir/timing.rpt
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
write_netlist $out_dir/$top.v
report_tns >> $out_dir/timing.rpt
report_checks -path_count 10 >> $out_dir/timing.rpt

# One line for each failing endpoint, because the ten worst paths are often
# the same path in ten instances.
report_checks -path_count 5000 -format end -slack_max 0 > $out_dir/endpoints.rpt
