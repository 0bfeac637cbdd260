# =============================================================================
# macro_orient.tcl : memory macros with their pins to the left
# =============================================================================

# In orm_llr, register files whose pin edge faced right (R180 or MY) left
# hundreds of spacing markers on M4 along that edge, and none once mirrored
# to face left. Each macro is therefore turned to face left in the same box.
set facing_left [dict create R180 MX MY R0]

# In orm_cpr, left-facing register files still left shorts and end-of-line
# markers on M4 wherever an M5 track ran over their pin column, because the
# router then drops a via onto the pin whose M4 patch reaches the supply
# rails 24 nm inside the macro. A macro whose pin column lay within 0.1 um
# of an M5 supply strap was hemmed in the same way. Each macro is therefore
# moved, by the least step that serves, until its pins lie midway between
# two M5 tracks and at least 0.5 um clear of the strap pairs, so that every
# pin is reached along M4.

# M5 strap pairs, as offsets from the core edge (nm). They follow the
# platform's power grid (0.12 um stripes 0.072 um apart, every 5.4 um from
# 0.3 um) and must be changed with it.
set ::strap_pitch   5400
set ::strap_centre  300
set ::strap_low     -60
set ::strap_high    252
set ::strap_margin  500
set ::search_steps  40

proc pin_column {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL"} {
          return [list $layer [expr {([$box xMin] + [$box xMax]) / 2}]]
        }
      }
    }
  }
  return {}
}

proc clear_of_straps {x core} {
  global strap_pitch strap_centre strap_low strap_high strap_margin
  set band_start [expr {[$core xMin] + $strap_centre + $strap_low - $strap_margin}]
  set band_width [expr {$strap_high - $strap_low + 2 * $strap_margin}]
  return [expr {($x - $band_start) % $strap_pitch >= $band_width}]
}

proc clear_of_macros {block instance x y width height halo} {
  foreach other [$block getInsts] {
    if {$other eq $instance || ![[$other getMaster] isBlock]} {
      continue
    }
    set box [$other getBBox]
    if {$x - $halo < [$box xMax] && $x + $width + $halo > [$box xMin] &&
        $y < [$box yMax] && $y + $height > [$box yMin]} {
      return 0
    }
  }
  return 1
}

proc column_x {block instance x y} {
  global search_steps
  set master [$instance getMaster]
  set column [pin_column $master]
  if {$column eq {}} {
    return $x
  }
  lassign $column pin_layer pin_center
  set track_layer [[$pin_layer getUpperLayer] getUpperLayer]
  set tracks [[$block findTrackGrid $track_layer] getGridX]
  set origin [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $origin}]

  set core [$block getCoreArea]
  set dbu [$block getDefUnits]
  set halo [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $dbu)}]
  set width [$master getWidth]
  set height [$master getHeight]

  set gap [expr {$origin + $pitch / 2 - $pin_center}]
  set base [expr {$x - (($x - $gap) % $pitch)}]
  set candidates {}
  for {set step [expr {-$search_steps}]} {$step <= $search_steps} {incr step} {
    set candidate [expr {$base + $step * $pitch}]
    lappend candidates [list [expr {abs($candidate - $x)}] $candidate]
  }
  foreach entry [lsort -integer -index 0 $candidates] {
    set candidate [lindex $entry 1]
    if {$candidate >= [$core xMin] && $candidate + $width <= [$core xMax] &&
        [clear_of_straps $candidate $core] &&
        [clear_of_macros $block $instance $candidate $y $width $height $halo]} {
      return $candidate
    }
  }
  puts "macro_orient: no clear column for [$instance getName], left in place"
  return $x
}

# =============================================================================
# Orientation and column of each macro
# =============================================================================

set block [ord::get_db_block]
set dbu [$block getDefUnits]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {![$master isBlock]} {
    continue
  }
  set orient [$instance getOrient]
  if {[dict exists $facing_left $orient]} {
    set orient [dict get $facing_left $orient]
  }

  set box [$instance getBBox]
  set old_x [$box xMin]
  set y [$box yMin]
  set x [column_x $block $instance $old_x $y]
  set status [$instance getPlacementStatus]
  $instance setPlacementStatus PLACED
  place_macro -macro_name [$instance getName] \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation $orient
  $instance setPlacementStatus $status
  set moved [$instance getBBox]
  puts "macro_orient: [$instance getName] [$instance getOrient]\
    at ([$moved xMin], [$moved yMin]), moved by [expr {[$moved xMin] - $old_x}]"
}
