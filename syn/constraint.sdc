# =============================================================================
# constraint.sdc : 440 MHz core clock and port delays
# =============================================================================

current_design btp_top

set clock_period   2272
set input_max      450
set input_min      50
set output_max     450
set output_min     50

create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $input_max  -clock core_clock $data_inputs
set_input_delay  -min $input_min  -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
