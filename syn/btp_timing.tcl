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

set resets [get_ports -quiet {rst_n presetn}]

# Routed netlists carry parasitics and a built clock tree. Before placement the
# resets are not buffered, so their paths into flop and latch inputs, macro
# pins and clock-gate enables are not timed. Their few gates to the outputs
# (prdata, pready and pslverr at the top) are timed.
if { [info exists ::env(BTP_SPEF)] } {
  read_spef $::env(BTP_SPEF)
  set_propagated_clock [all_clocks]
} elseif {[llength $resets] > 0} {
  set_false_path -from $resets -to [concat [all_registers -data_pins] \
                                      [get_pins -quiet -hierarchical -filter "name == ENA" *]]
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

# -----------------------------------------------------------------------------
# Slack figures and verdict
# -----------------------------------------------------------------------------
# Each figure is judged as written. A negative figure, or one that was not
# found, fails the verdict.
set figures {}

proc worst_slack {min_max args} {
  set ends [find_timing_paths -path_delay $min_max -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    return "none"
  }
  return [format %.1f [get_property [lindex $ends 0] slack]]
}

proc figure {label slack} {
  global report figures
  set out [open $report a]
  puts $out "worst slack $label $slack"
  close $out
  lappend figures $label $slack
}

figure max [worst_slack max]
figure min [worst_slack min]

# Reset to outputs
set reset_max none
set reset_min none
if {[llength $resets] > 0} {
  set reset_max [worst_slack max -from $resets -to [all_outputs]]
  set reset_min [worst_slack min -from $resets -to [all_outputs]]
}
if {$reset_max != "none" || $reset_min != "none"} {
  report_checks -path_delay min_max -from $resets -to [all_outputs] -digits 1 >> $report
  figure "max reset to outputs" $reset_max
  figure "min reset to outputs" $reset_min
} elseif {[llength $resets] > 0 &&
          [llength [find_timing_paths -from $resets -to [all_outputs] -unconstrained]] > 0} {
  figure "reset to outputs" unconstrained
} elseif {$top == "btp_top"} {
  figure "reset to outputs" none
} else {
  set out [open $report a]
  puts $out "reset to outputs: no timed path from rst_n or presetn to an output"
  close $out
}

# The lockup latches of the RAM wrapper borrow time at their D pins, where
# slack then reads 0, and negative only past the borrow limit. Setup is given
# apart at every other endpoint, the macro pins behind the latches included.
set latch_pins [all_registers -level_sensitive -data_pins]
if {[llength $latch_pins] > 0} {
  set past [concat [all_registers -edge_triggered -data_pins] [all_outputs] \
              [get_pins -quiet -hierarchical -filter "name == ENA" *]]
  report_checks -path_delay max -to $latch_pins -digits 1 >> $report
  set out [open $report a]
  puts $out [format "lockup latches %d" [llength $latch_pins]]
  close $out
  figure "max past latches" [worst_slack max -to $past]
  figure "max into latches" [worst_slack max -to $latch_pins]
}

# Verdict
set failed {}
foreach {label slack} $figures {
  if {![string is double -strict $slack] || $slack < 0} {
    lappend failed "$label $slack"
  }
}
set out [open $report a]
if {[llength $failed] == 0} {
  puts $out "timing met"
} else {
  puts $out "timing not met: [join $failed {, }]"
}
close $out
