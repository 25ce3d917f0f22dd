# =============================================================================
# btp_power.tcl : dynamic power of the synthesized netlist from activity
# =============================================================================

foreach lib $::env(BTP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BTP_NETLIST)
link_design btp_top
read_sdc $::env(BTP_SDC)

read_vcd -scope btp_tb/dut $::env(BTP_VCD)
report_activity_annotation
report_power -digits 6
