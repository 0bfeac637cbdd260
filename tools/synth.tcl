# =============================================================================
# synth.tcl : synthesis of one top with timing and area reports
# =============================================================================

lassign $argv top file_list sdc out_dir threads libraries dont_use parameters kept

# -----------------------------------------------------------------------------
# File list reader
# -----------------------------------------------------------------------------

proc read_file_list {path options_name files_name} {
  upvar $options_name options
  upvar $files_name files

  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  close $channel

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} { lappend options -include $folder }
      }
    } elseif {[string match +define+* $word]} {
      foreach macro [lrange [split $word +] 2 end] {
        if {$macro ne ""} { lappend options -define $macro }
      }
    } elseif {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] options files
    } else {
      lappend files $word
    }
  }
}

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------

foreach library $libraries {
  read_liberty $library
}
set_dont_use -quiet $dont_use

set options {}
set files {}
read_file_list $file_list options files
foreach parameter $parameters {
  lappend options -parameter $parameter
}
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

synthesize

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
