# =============================================================================
# btp_power_routed.tcl : dynamic power of each instance of a routed unit
# =============================================================================

foreach lib $::env(BTP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BTP_NETLIST)
link_design $::env(BTP_TOP)
read_sdc $::env(BTP_SDC)
read_spef $::env(BTP_SPEF)
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Leaf pins
# -----------------------------------------------------------------------------
set leaf_pins {}
set output_pins {}
set flop_pins {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set flop [string match DFF* [get_property $cell ref_name]]
  foreach pin [get_pins -quiet -of_objects $cell] {
    lappend leaf_pins $pin
    if {[get_property $pin direction] eq "output"} {
      lappend output_pins $pin
      if {$flop} {
        lappend flop_pins $pin
      }
    }
  }
}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports [get_full_name $port]] < 0} {
    lappend data_inputs $port
  }
}

proc annotated {pins} {
  set count 0
  foreach pin $pins {
    set origin [lindex [get_property $pin activity] 2]
    incr count [expr {$origin eq "vcd" || $origin eq "saif"}]
  }
  return $count
}

# -----------------------------------------------------------------------------
# Instances
# -----------------------------------------------------------------------------
# Every instance uses the one netlist, so the activity of the previous one is
# removed before the next is read. A pin missing from an activity file then
# shows as unannotated instead of keeping an old value.
set listing [open $::env(BTP_INSTANCES)]
set count 0
while {[gets $listing line] >= 0} {
  lassign $line instance activity
  unset_power_activity -pins $leaf_pins
  if {[llength $data_inputs] > 0} {
    unset_power_activity -input_ports $data_inputs
  }
  if {[annotated $flop_pins] != 0} {
    puts "Error: activity of the previous instance left on flop outputs"
    exit 1
  }
  read_vcd -scope btp_routed_replay_tb/u_unit $activity

  puts "Instance $instance"
  puts "annotated nets [annotated $output_pins] of [llength $output_pins]"
  puts "annotated flop outputs [annotated $flop_pins] of [llength $flop_pins]"
  report_power -digits 6
  incr count
}
close $listing
puts "instances $count"
puts "End"
