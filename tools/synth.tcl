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

# -----------------------------------------------------------------------------
# Paths across kept borders
# -----------------------------------------------------------------------------

# Over 4 million cells FLOW-040 leaves out the paths that cross the border of
# a kept module, so they are timed here with ideal clocks. The pins of a kept
# instance cannot be named, so a border is found as a net of the top whose
# pins and ports lie in more than one kept instance or in the top and a kept
# instance.
proc pin_scope {pin} {
  set name [get_full_name $pin]
  set cell [string range $name 0 [expr {[string last / $name] - 1}]]
  return [string range $cell 0 [expr {[string last / $cell] - 1}]]
}

proc border_nets {} {
  set clocks {}
  foreach port [all_inputs] {
    dict set clocks [get_full_name $port] 1
  }
  foreach port [all_inputs -no_clocks] {
    dict unset clocks [get_full_name $port]
  }

  set nets {}
  foreach net [get_nets -quiet -regexp {[^/]*}] {
    if {[dict exists $clocks [get_full_name $net]]} {
      continue
    }
    set scopes {}
    if {[llength [get_ports -quiet -of_objects $net]] > 0} {
      dict set scopes {} 1
    }
    foreach pin [get_pins -quiet -of_objects $net] {
      dict set scopes [pin_scope $pin] 1
    }
    if {[dict size $scopes] > 1} {
      lappend nets $net
    }
  }
  return $nets
}

proc write_crossing {nets out_dir} {
  set limit 5000
  set summary [open $out_dir/crossing.rpt w]
  puts $summary "border nets [llength $nets]"
  if {[llength $nets] == 0} {
    close $summary
    return
  }

  report_checks -through $nets -path_count $limit -format end -slack_max 0 \
    > $out_dir/crossing_endpoints.rpt
  report_checks -through $nets -path_count 1 -format end > $out_dir/crossing_worst.rpt

  set failing 0
  set total 0.0
  set channel [open $out_dir/crossing_endpoints.rpt r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Endpoint .*, slack (-?[0-9.]+)} $line -> slack]} {
      incr failing
      set total [expr {$total + $slack}]
    }
  }
  close $channel

  set channel [open $out_dir/crossing_worst.rpt r]
  set worst_found [regexp -line {^Endpoint .*, slack (-?[0-9.]+)} [read $channel] -> worst]
  close $channel
  file delete $out_dir/crossing_worst.rpt

  if {$worst_found} {
    puts $summary "worst slack $worst"
    puts $summary "tns [format %.4f $total]"
    puts $summary "failing endpoints $failing[expr {$failing >= $limit ? { or more} : {}}]"
  }
  close $summary
  if {$worst_found} {
    report_checks -through $nets -path_count 1 >> $out_dir/crossing.rpt
  }
}

if {[llength $kept] > 0} {
  write_crossing [border_nets] $out_dir
}
