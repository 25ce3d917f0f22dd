# =============================================================================
# constraint.sdc : 440 MHz core clock and port delays
# =============================================================================

set clock_period   2272
set io_latency     250
set input_max      450
set input_min      50
set output_max     450
set output_min     50

# Before clock tree synthesis the core clock carries the expected tree
# latency as ideal network latency. The propagated tree replaces it.
create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks core_clock]
set_clock_latency $io_latency [get_clocks core_clock]

# Port delays are taken from a virtual clock whose source latency stands for
# the core clock tree at the flops on the other side of the ports. Without it
# the propagated tree of a laid-out unit puts every input port in hold
# violation by the whole insertion delay (about 270 ps at the slow corner).
# The value is one for both corners, so port-to-flop hold at the fast corner
# is optimistic by the difference of the two insertion delays.
create_clock -name io_clock -period $clock_period
set_clock_latency -source $io_latency [get_clocks io_clock]
set_clock_uncertainty 20 [get_clocks io_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $input_max  -clock io_clock $data_inputs
set_input_delay  -min $input_min  -clock io_clock $data_inputs
set_output_delay -max $output_max -clock io_clock [all_outputs]
set_output_delay -min $output_min -clock io_clock [all_outputs]
