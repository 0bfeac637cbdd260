# =============================================================================
# summary.tcl : routed timing, area and DRC figures of one unit
# =============================================================================

set summary_file $::env(REPORTS_DIR)/6_summary.rpt
set summary [open $summary_file w]

proc put_figure {channel name value} {
  puts $channel [format "%-20s %s" $name $value]
}

put_figure $summary design $::env(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Timing at each corner
# -----------------------------------------------------------------------------

foreach clock [all_clocks] {
  put_figure $summary "period_[get_name $clock]" [get_property $clock period]
}

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [worst_slack $min_max -corner $corner]
    set total [total_negative_slack $min_max -corner $corner]
    put_figure $summary "${check}_wns_$corner" [format %.1f $worst]
    put_figure $summary "${check}_tns_$corner" [format %.1f $total]
  }
}

# -----------------------------------------------------------------------------
# Area and utilization
# -----------------------------------------------------------------------------

# The design area counts every cell but the fillers, as report_design_area
# does, so the utilization is that of the core after timing repair.
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set die [$block getDieArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

set cell_area 0.0
set cell_count 0
set macro_count 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller]} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
}

put_figure $summary instances $cell_count
put_figure $summary macros $macro_count
put_figure $summary cell_area_um2 [format %.1f $cell_area]
put_figure $summary core_area_um2 [format %.1f $core_area]
put_figure $summary die_area_um2 [format %.1f $die_area]
put_figure $summary utilization_pct [format %.1f [expr {100.0 * $cell_area / $core_area}]]

# -----------------------------------------------------------------------------
# Router DRC
# -----------------------------------------------------------------------------

# The router writes one "violation type" record a marker. A missing report is
# left out of the summary, so the check fails.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  put_figure $summary drc_violations $violations
}

close $summary
