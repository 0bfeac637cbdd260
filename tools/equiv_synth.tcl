# =============================================================================
# equiv_synth.tcl : synthesis of one piece for an equivalence check
# =============================================================================

lassign $argv top file_list sdc out_dir threads libraries dont_use parameters boxes

source [file join [file dirname [info script]] synth_read.tcl]

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------

lassign [read_inputs $libraries $dont_use $file_list $parameters] options files

# Submodules of a split piece stay instances, one box for each set of
# parameters, named as the reference names them.
foreach box $boxes {
  lappend options -blackbox $box
}
read_rtl -top $top -boxes_by_parameters {*}$options {*}$files

set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc

# -----------------------------------------------------------------------------
# Netlist and stages
# -----------------------------------------------------------------------------

synthesize -stages $out_dir/stages
report_results > $out_dir/results.rpt
write_netlist $out_dir/$top.v
