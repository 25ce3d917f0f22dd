# =============================================================================
# constraint.sdc : 440 MHz core clock and port delays
# =============================================================================

set clock_period   2272
set input_max      450
set input_min      50
set output_max     450
set output_min     50

create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks core_clock]

# Port delays are taken from the clock at one register of the design, because
# the flops across the ports sit on the same clock tree. Timed from the clock
# port instead, every input of a laid-out unit misses hold by the whole tree
# insertion delay. The register is the first edge-triggered one found, so a
# gated one can be chosen and port timing is then off by one clock gate delay.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set data_inputs   [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $input_max  -clock core_clock -reference_pin $reference_pin $data_inputs
set_input_delay  -min $input_min  -clock core_clock -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_max -clock core_clock -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $reference_pin [all_outputs]
