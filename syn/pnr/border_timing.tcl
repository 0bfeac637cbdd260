# =============================================================================
# border_timing.tcl : paths across unit borders of the assembled top
# =============================================================================

set corner   $::env(BORDER_CORNER)
set top      $::env(BORDER_TOP)
set units    $::env(BORDER_UNITS)
set reports  $::env(BORDER_REPORTS)

# =============================================================================
# Design
# =============================================================================

define_corners $corner
foreach library $::env(BORDER_LIBS) {
  read_liberty -corner $corner $library
}
foreach netlist $::env(BORDER_NETLISTS) {
  read_verilog $netlist
}
link_design -hier $top

# The top's ports meet the chip's neighbours as every unit's ports meet its
# own, so the units' constraints serve the top as well.
read_sdc $::env(BORDER_SDC)

# Each unit's clock tree was built for its own layout, and the tree of the
# top that balances them is not. The clock is ideal, so every border check
# carries the skew that the constraints allow between two units instead.
set_clock_uncertainty -setup $clock_skew [all_clocks]
set_clock_uncertainty -hold  $clock_skew [all_clocks]

# The uncertainty also reaches the checks of the top's ports, whose delays
# already hold that skew, so they are set again without it to count it once.
set top_inputs  [all_inputs -no_clocks]
set top_outputs [all_outputs]
set_input_delay  -max [expr {$input_delay_max - $clock_skew}]  -clock i_clk {*}$reference $top_inputs
set_input_delay  -min [expr {$input_delay_min + $clock_skew}]  -clock i_clk {*}$reference $top_inputs
set_output_delay -max [expr {$output_delay_max - $clock_skew}] -clock i_clk {*}$reference $top_outputs
set_output_delay -min [expr {$output_delay_min + $clock_skew}] -clock i_clk {*}$reference $top_outputs

# =============================================================================
# Units
# =============================================================================

proc escape {name} {
  return [string map {[ \\[ ] \\] * \\* ? \\?} $name]
}

proc unit_module {cell} {
  set module [get_property $cell ref_name]
  foreach unit $::units {
    if {$module eq $unit || [string match ${unit}__* $module]} {
      return $unit
    }
  }
  return {}
}

# Units are found below the modules that only assemble them.
proc find_units {scope} {
  set found {}
  set pattern [expr {$scope eq {} ? {*} : "[escape $scope]/*"}]
  foreach cell [get_cells -quiet $pattern] {
    if {[$cell is_leaf]} {
      continue
    }
    set name [get_full_name $cell]
    if {[unit_module $cell] ne {}} {
      lappend found $name [unit_module $cell]
    } else {
      lappend found {*}[find_units $name]
    }
  }
  return $found
}

set unit_paths [find_units {}]
set unit_of_path [dict create {*}$unit_paths]
puts "border: [dict size $unit_of_path] unit instances"

# Parasitics of each routed unit, for every instance of it
foreach {module spef} $::env(BORDER_SPEFS) {
  dict for {path unit} $unit_of_path {
    if {$unit eq $module} {
      read_spef -path $path $spef
    }
  }
}

proc unit_of_pin {name} {
  set scope $name
  while {[set cut [string last / $scope]] >= 0} {
    set scope [string range $scope 0 [expr {$cut - 1}]]
    if {[dict exists $::unit_of_path $scope]} {
      return $scope
    }
  }
  return {}
}

proc leaf_pins {pin} {
  set pins {}
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq {}} {
    return $pins
  }
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    lappend pins [$iterator next]
  }
  $iterator finish
  return $pins
}

# =============================================================================
# Border connections
# =============================================================================

# A connection runs from the leaf pin that drives a unit's output to a leaf
# pin in another unit. Each is named by the two unit ports that it leaves
# and enters.
set load_port   [dict create]
set output_pins {}
dict for {path unit} $unit_of_path {
  foreach pin [get_pins -quiet [escape $path]/*] {
    if {[get_property $pin direction] eq "output"} {
      lappend output_pins $pin
      continue
    }
    foreach leaf [leaf_pins $pin] {
      set name [get_full_name $leaf]
      if {[string first $path/ $name] == 0 && [get_property $leaf direction] eq "input"} {
        dict set load_port $name [get_full_name $pin]
      }
    }
  }
}

set connections {}
foreach pin $output_pins {
  set port [get_full_name $pin]
  set from_unit [unit_of_pin $port/]
  set leaves [leaf_pins $pin]
  set driver {}
  foreach leaf $leaves {
    if {[get_property $leaf direction] eq "output"
        && [unit_of_pin [get_full_name $leaf]] eq $from_unit} {
      set driver $leaf
    }
  }
  if {$driver eq {}} {
    continue
  }
  foreach leaf $leaves {
    set name [get_full_name $leaf]
    if {[get_property $leaf direction] ne "input"} {
      continue
    }
    set to_unit [unit_of_pin $name]
    if {$to_unit eq {} || $to_unit eq $from_unit} {
      continue
    }
    set to_port [expr {[dict exists $load_port $name] ? [dict get $load_port $name] : $name}]
    lappend connections [list $port $to_port $driver $leaf]
  }
}
puts "border: [llength $connections] connections"

# Every connection is one route between two units, timed as the constraints
# budget it, and no top-level route exists. Its delay is set on each arc from
# the driver to the load, and its first segment loads the driver on the late
# side. A load set on a net replaces the parasitics read for it, so that load
# is the route's segment plus the net's wire from the parasitics. Both units
# hold a border net in their parasitics and the file read last gives it, so
# that wire is the port wire of one side only.
set route_wire_max [expr {$segment_length * $wire_cap}]
set scene          [sta::cmd_corner]
set loaded         {}
set on_parasitics  0
foreach connection $connections {
  lassign $connection port to_port driver load
  set_assigned_delay -net -max -from $driver -to $load $route_max
  set_assigned_delay -net -min -from $driver -to $load $route_min
  set net [get_nets -of_objects $driver]
  set net_name [get_full_name $net]
  if {![dict exists $loaded $net_name]} {
    set own_wire [sta::capacitance_sta_ui [$net wire_capacitance $scene max]]
    if {$own_wire > 0} {
      incr on_parasitics
    }
    dict set loaded $net_name [list $net $own_wire]
  }
}
dict for {net_name route_net} $loaded {
  lassign $route_net net own_wire
  set_load -max [expr {$own_wire + $route_wire_max}] $net
}
puts "border: [dict size $loaded] border nets loaded with\
  [format %.1f $route_wire_max] fF of route, $on_parasitics of them on their parasitics"

# =============================================================================
# Sides of a border
# =============================================================================

# A side is a register where the border pin reaches one through buffers and
# inverters alone. Memory macros count as registers.
proc is_register {cell} {
  set library_cell [get_property $cell liberty_cell]
  return [expr {$library_cell ne {} && [get_property $library_cell is_sequential]}]
}

proc is_repeater {cell} {
  set library_cell [get_property $cell liberty_cell]
  return [expr {$library_cell ne {} && ([get_property $library_cell is_buffer]
                || [get_property $library_cell is_inverter])}]
}

proc driver_side {pin unit} {
  for {set depth 0} {$depth < 64} {incr depth} {
    set cell [get_cells -of_objects $pin]
    if {[is_register $cell]} {
      return register
    }
    if {![is_repeater $cell]} {
      return logic
    }
    set next {}
    foreach input [get_pins -of_objects $cell] {
      if {[get_property $input direction] ne "input"} {
        continue
      }
      foreach leaf [leaf_pins $input] {
        if {[get_property $leaf direction] eq "output"} {
          set next $leaf
        }
      }
    }
    if {$next eq {} || [unit_of_pin [get_full_name $next]] ne $unit} {
      return logic
    }
    set pin $next
  }
  return logic
}

proc load_side {pin unit} {
  set pending [list $pin]
  set seen 0
  while {[llength $pending] > 0 && $seen < 256} {
    set pin [lindex $pending end]
    set pending [lrange $pending 0 end-1]
    incr seen
    set cell [get_cells -of_objects $pin]
    if {[is_register $cell]} {
      continue
    }
    if {![is_repeater $cell]} {
      return logic
    }
    foreach output [get_pins -of_objects $cell] {
      if {[get_property $output direction] ne "output"} {
        continue
      }
      foreach leaf [leaf_pins $output] {
        if {[get_property $leaf direction] ne "input"} {
          continue
        }
        if {[unit_of_pin [get_full_name $leaf]] ne $unit} {
          return logic
        }
        lappend pending $leaf
      }
    }
  }
  return [expr {[llength $pending] == 0 ? "register" : "logic"}]
}

# =============================================================================
# Reports
# =============================================================================

proc bus {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

proc slack_text {value} {
  if {$value eq {} || [string is alpha $value] || abs($value) > 1e6} {
    return untimed
  }
  return [format %.1f $value]
}

set borders [dict create]
set channel [open $reports/connections_$corner.rpt w]
puts $channel [format "%-10s %-10s %-10s  %s" setup hold sides connection]
foreach connection $connections {
  lassign $connection port to_port driver load
  set from_unit [unit_of_pin $port/]
  set to_unit [unit_of_pin [get_full_name $load]]
  set setup [get_property $load slack_max]
  set hold [get_property $load slack_min]
  set sides "[driver_side $driver $from_unit]-[load_side $load $to_unit]"
  puts $channel [format "%-10s %-10s %-17s %s -> %s" \
    [slack_text $setup] [slack_text $hold] $sides $port $to_port]

  set key [list [bus $port] [bus $to_port]]
  if {![dict exists $borders $key]} {
    dict set borders $key [list $setup $hold 0 0]
  }
  lassign [dict get $borders $key] border_setup border_hold count combinational
  if {$setup < $border_setup} { set border_setup $setup }
  if {$hold < $border_hold} { set border_hold $hold }
  if {$sides eq "logic-logic"} { incr combinational }
  dict set borders $key [list $border_setup $border_hold [incr count] $combinational]
}
close $channel

# One line for each pair of unit ports, worst slack first. A border fails
# the premise of the constraints where any of its connections has logic on
# both sides.
set rows {}
dict for {key value} $borders {
  lappend rows [concat $key $value]
}
set rows [lsort -real -index 2 $rows]

set worst_setup {}
set worst_hold {}
set failing 0
set channel [open $reports/borders_$corner.rpt w]
puts $channel "corner $corner"
puts $channel "connections [llength $connections]"
puts $channel "borders [llength $rows]"
foreach row $rows {
  lassign $row from to setup hold count combinational
  if {$worst_setup eq {} || $setup < $worst_setup} { set worst_setup $setup }
  if {$worst_hold eq {} || $hold < $worst_hold} { set worst_hold $hold }
  if {$combinational > 0} { incr failing }
}
puts $channel "worst setup [slack_text $worst_setup]"
puts $channel "worst hold [slack_text $worst_hold]"
puts $channel "combinational borders $failing"
puts $channel ""
puts $channel [format "%-10s %-10s %-6s %-6s %s" setup hold bits comb border]
foreach row $rows {
  lassign $row from to setup hold count combinational
  puts $channel [format "%-10s %-10s %-6d %-6d %s -> %s" \
    [slack_text $setup] [slack_text $hold] $count $combinational $from $to]
}
close $channel

# The worst path of each border that fails the premise, whole
set channel [open $reports/paths_$corner.rpt w]
close $channel
foreach row $rows {
  lassign $row from to setup hold count combinational
  if {$combinational == 0} {
    continue
  }
  set pins [get_pins -quiet [escape $from]*]
  report_checks -through $pins -path_delay max -format full -digits 1 >> $reports/paths_$corner.rpt
  report_checks -through $pins -path_delay min -format full -digits 1 >> $reports/paths_$corner.rpt
}
puts "border: $corner worst setup [slack_text $worst_setup] hold [slack_text $worst_hold],\
  [llength $rows] borders, $failing with logic on both sides"
