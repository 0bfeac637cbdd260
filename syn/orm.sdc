# =============================================================================
# orm.sdc : clock and port delays, ASAP7 units (ps)
# =============================================================================

set clock_period     2500
set input_delay_max  500
set input_delay_min  50
set output_delay_max 500
set output_delay_min 50

create_clock -name i_clk -period $clock_period [get_ports i_clk]

set_input_delay  -max $input_delay_max  -clock i_clk [all_inputs -no_clocks]
set_input_delay  -min $input_delay_min  -clock i_clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
set_output_delay -min $output_delay_min -clock i_clk [all_outputs]
