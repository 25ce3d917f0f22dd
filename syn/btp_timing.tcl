# =============================================================================
# btp_timing.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

foreach lib $::env(BTP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BTP_NETLIST)
link_design btp_top
read_sdc $::env(BTP_SDC)

# Resets are not buffered before placement, so only data pins are timed
set_false_path -from [get_ports {rst_n presetn}]

set report $::env(BTP_REPORT)
report_checks -path_delay max -group_path_count 20 -fields {slew cap input_pins} \
  -digits 1 > $report
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 10 -digits 1 >> $report
report_wns -digits 1 >> $report
report_tns -digits 1 >> $report
report_checks -path_delay min -group_path_count 5 -digits 1 >> $report
report_worst_slack -min -digits 1 >> $report
