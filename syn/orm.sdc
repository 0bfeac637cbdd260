# =============================================================================
# orm.sdc : clock and port delays, ASAP7 units (ps)
# =============================================================================

set clock_period 2500

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# =============================================================================
# Neighbouring unit
# =============================================================================

# A port of a unit is taken to meet a register of the neighbouring unit
# across one route. The port delays model that register and route, so that a
# path from one unit into the next is split between them as it will be in
# the chip.

# Some borders in the detector have no register on one side. The engine's
# o_free comes from count_r through logic, the dispatcher is logic alone from
# its inputs to the engines' queue write enables and the loader's start, and
# the collector's beat_r selects each engine's output word, which its engine
# mux takes to the o_symm register. The own logic of orm_top, orm_tap and
# orm_bcjr lies between two routes as well. Such a path crosses two or three
# layouts in one clock, so the port delays are no budget for it, and it is
# timed on the assembled unit netlists by the border timing (make pnr-border).

# DFFHQNx2 of the RVT library at a 20 ps clock slew and a 6 fF load. Clock
# to QN is about 100 ps at the slow corner and 50 ps at the fast one, and
# each bound takes the corner that is worse for its check.
set clock_to_q_max 110
set clock_to_q_min 40
set setup_time     25
set hold_time      10

# Route between neighbouring units, buffered, at most about 1 mm at the slow
# corner. The shortest route is taken as no delay at all.
set route_max      150
set route_min      0

# The neighbour's clock comes from the same tree as this unit's own, so the
# delays are given from the clock at one of the unit's own registers. Once
# the clock tree is built they then carry its insertion delay at each corner.
# A 50 ps skew between that register and the neighbour's is allowed, against
# each check.
set clock_skew     50

set reference_pin [lindex [all_registers -clock_pins] 0]
set reference {}
if {$reference_pin ne {}} {
  set reference [list -reference_pin $reference_pin]
}

# =============================================================================
# Port delays
# =============================================================================

set input_delay_max  [expr {$clock_to_q_max + $route_max + $clock_skew}]
set input_delay_min  [expr {$clock_to_q_min + $route_min - $clock_skew}]
set output_delay_max [expr {$route_max + $setup_time + $clock_skew}]
set output_delay_min [expr {$route_min - $hold_time - $clock_skew}]

set_input_delay  -max $input_delay_max  -clock i_clk {*}$reference [all_inputs -no_clocks]
set_input_delay  -min $input_delay_min  -clock i_clk {*}$reference [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock i_clk {*}$reference [all_outputs]
set_output_delay -min $output_delay_min -clock i_clk {*}$reference [all_outputs]

# The segment and preamble reports of orm_cpr leave its registers through
# its hold and output buffers and reach its ports up to about 400 ps after
# the clock in its layout, and the monitor takes them through the deep tree
# of its energy sums. The assembled timing missed setup on these borders with
# the input delay above, so the monitor's report ports get the carrier's
# arrival instead. The other units that take the reports met it.
set report_arrival   410
set report_delay_max [expr {$report_arrival + $route_max + $clock_skew}]
set report_ports     [get_ports -quiet {i_rpt_valid i_rpt_seg i_rpt_good i_pilot_err
                                        i_seg_err_energy* i_seg_ref_energy* i_pre_valid
                                        i_pre_err_energy* i_pre_ref_energy*}]
if {[llength [get_ports -quiet i_seg_err_energy*]] > 0} {
  set_input_delay -max $report_delay_max -clock i_clk {*}$reference $report_ports
}

# The own logic of orm_tap drives the tap set of its children from registers
# through its hold and port buffers, and forms their clear and the start of
# orm_tap_track from the configuration and its state through logic. On these
# ports the clock is split between the two sides: the own logic's outputs
# must arrive by the split, and the children take them at it. Each side is
# recognized by its port names. The own logic's ports are named after the
# first child pin that they drive, so u_pass_i_taps also feeds i_start_taps
# of orm_tap_track and u_pass_i_clear its i_clear.
set taps_arrival   410
set start_arrival  1400
set taps_delay_max  [expr {$taps_arrival + $route_max + $clock_skew}]
set start_delay_max [expr {$start_arrival + $route_max + $clock_skew}]

set glue_taps [get_ports -quiet u_pass_i_taps*]
if {[llength $glue_taps] > 0} {
  set_output_delay -max [expr {$clock_period - $taps_arrival}] \
    -clock i_clk {*}$reference $glue_taps
  set_output_delay -max [expr {$clock_period - $start_arrival}] \
    -clock i_clk {*}$reference [get_ports {u_track_i_start u_pass_i_clear}]
}

# orm_tap_pass
if {[llength [get_ports -quiet i_taps*]] > 0 && [llength [get_ports -quiet i_cap_rd_data*]] > 0} {
  set_input_delay -max $taps_delay_max -clock i_clk {*}$reference [get_ports i_taps*]
  set_input_delay -max $start_delay_max -clock i_clk {*}$reference [get_ports i_clear]
}

# orm_tap_track
if {[llength [get_ports -quiet i_trk_tgt*]] > 0 && [llength [get_ports -quiet i_start_norm*]] > 0} {
  set_input_delay -max $taps_delay_max -clock i_clk {*}$reference [get_ports i_start_taps*]
  set_input_delay -max $start_delay_max -clock i_clk {*}$reference [get_ports {i_start i_clear}]
}

# =============================================================================
# Port drive and load
# =============================================================================

# Every input is driven by the neighbour's register, from its clock pin at
# the clock slew above. The timer adds only the part of its delay that the
# input's own load brings beyond no load, so the clock to Q of the input
# delay is not counted twice.
set register_cell  DFFHQNx2_ASAP7_75t_R
set clock_slew     20

# Every output drives the first segment of the buffered route and the input
# pin of its first buffer. The resizer splits a wire with a buffer beyond
# 178 um in this library at the slow corner, with the signal wire of the
# platform at 0.173 fF/um. The input pin of BUFx2 is 0.51 fF at the slow
# corner and 0.58 fF at the fast one. The shortest route, taken above as no
# delay, loads the output with that pin alone.
set segment_length 178
set wire_cap       0.173
set buffer_pin_max 0.51
set buffer_pin_min 0.58
set route_load_max [expr {$segment_length * $wire_cap + $buffer_pin_max}]
set route_load_min $buffer_pin_min

set_driving_cell -lib_cell $register_cell -from_pin CLK -pin QN \
  -input_transition_rise $clock_slew -input_transition_fall $clock_slew \
  [all_inputs -no_clocks]
set_load -max $route_load_max [all_outputs]
set_load -min $route_load_min [all_outputs]
