# =============================================================================
# macro_orient.tcl : memory macros with their pins to the left
# =============================================================================

# In orm_llr, register files whose pin edge faced right (R180 or MY) left
# hundreds of spacing markers on M4 along that edge, and none once mirrored
# to face left. Each macro is therefore turned to face left in the same box.
# place_macro puts its pins back on their tracks.
set facing_left [dict create R180 MX MY R0]

set block [ord::get_db_block]
set dbu [$block getDefUnits]
foreach instance [$block getInsts] {
  set orient [$instance getOrient]
  if {![[$instance getMaster] isBlock] || ![dict exists $facing_left $orient]} {
    continue
  }
  set box [$instance getBBox]
  set x [expr {double([$box xMin]) / $dbu}]
  set y [expr {double([$box yMin]) / $dbu}]
  set status [$instance getPlacementStatus]
  $instance setPlacementStatus PLACED
  place_macro -macro_name [$instance getName] -location [list $x $y] \
    -orientation [dict get $facing_left $orient]
  $instance setPlacementStatus $status
  set moved [$instance getBBox]
  puts "macro_orient: [$instance getName] $orient to [$instance getOrient]\
    at ([$moved xMin], [$moved yMin])"
}
