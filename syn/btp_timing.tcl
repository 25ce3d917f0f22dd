# =============================================================================
# btp_timing.tcl : timing of a netlist at one corner
# =============================================================================

set top [expr { [info exists ::env(BTP_TOP)] ? $::env(BTP_TOP) : "btp_top" }]

foreach lib $::env(BTP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BTP_NETLIST)
link_design $top
read_sdc $::env(BTP_SDC)

# Routed netlists carry parasitics and a built clock tree. Before placement the
# resets are not buffered, so only data pins are timed.
if { [info exists ::env(BTP_SPEF)] } {
  read_spef $::env(BTP_SPEF)
  set_propagated_clock [all_clocks]
} else {
  set_false_path -from [get_ports {rst_n presetn}]
}

set report $::env(BTP_REPORT)
report_checks -path_delay max -group_path_count 20 -fields {slew cap input_pins} \
  -digits 1 > $report
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 10 -digits 1 >> $report
report_checks -path_delay min -group_path_count 5 -digits 1 >> $report

# Spy data field gates, whose enables must come from flops
set spy_enables [get_pins -quiet -hierarchical -filter "name == ENA" *g_field*]
if {$top == "btp_top" && [llength $spy_enables] == 0} {
  puts "Error: no spy data field gate found"
  exit 1
}
if {[llength $spy_enables] > 0} {
  report_checks -path_delay max -to $spy_enables -digits 1 >> $report
}
report_wns -digits 1 >> $report
report_tns -digits 1 >> $report
report_worst_slack -max -digits 1 >> $report
report_worst_slack -min -digits 1 >> $report

# The lockup latches of the RAM wrapper borrow time at their D pins, where
# slack then reads 0. Setup is judged at every other endpoint, the macro pins
# behind the latches included.
set latch_pins [all_registers -level_sensitive -data_pins]
if {[llength $latch_pins] > 0} {
  set worst ""
  foreach endpoints [list [all_registers -edge_triggered -data_pins] [all_outputs] \
                       [get_pins -quiet -hierarchical -filter "name == ENA" *]] {
    if {[llength $endpoints] == 0} {
      continue
    }
    set slack [get_property [lindex [find_timing_paths -path_delay max -to $endpoints] 0] slack]
    if {$worst == "" || $slack < $worst} {
      set worst $slack
    }
  }
  set into [get_property [lindex [find_timing_paths -path_delay max -to $latch_pins] 0] slack]
  report_checks -path_delay max -to $latch_pins -digits 1 >> $report
  set out [open $report a]
  puts $out [format "lockup latches %d" [llength $latch_pins]]
  puts $out [format "worst slack max past latches %.1f" $worst]
  puts $out [format "worst slack max into latches %.1f" $into]
  close $out
}
