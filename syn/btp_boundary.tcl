# =============================================================================
# btp_boundary.tcl : port delays of a synthesized layout unit
# =============================================================================

foreach lib $::env(BTP_LIBS) { read_liberty $lib }
read_verilog $::env(BTP_NETLIST)
link_design $::env(BTP_TOP)
set period 2272
create_clock -name core_clock -period $period [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock core_clock $inputs
set_output_delay 0 -clock core_clock [all_outputs]

set buses {}
set members {}
foreach port [concat $inputs [all_outputs]] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  dict set buses $bus [get_property $port direction]
  dict lappend members $bus $port
}

# A latch D pin is required at the falling edge, other endpoints at the rising
# one. Clock-gate enables are kept apart, because a gate takes its clock ahead
# of the register tree behind it.
set latches [all_registers -level_sensitive -data_pins]
set flops [all_registers -edge_triggered -data_pins]
set gates [get_pins -quiet -hierarchical -filter "name == ENA" *]

proc worst {paths required} {
  if {[llength $paths] == 0} { return "-" }
  return [format %.1f [expr {$required - [get_property [lindex $paths 0] slack]}]]
}

set out [open $::env(BTP_OUT) w]
dict for {bus direction} $buses {
  set ports [dict get $members $bus]
  if {$direction == "input"} {
    set to_flop [worst [find_timing_paths -path_delay max -from $ports -to $flops] $period]
    set to_latch "-"
    if {[llength $latches] > 0} {
      set to_latch [worst [find_timing_paths -path_delay max -from $ports -to $latches] [expr {$period / 2}]]
    }
    set to_gate "-"
    if {[llength $gates] > 0} {
      set to_gate [worst [find_timing_paths -path_delay max -from $ports -to $gates] $period]
    }
    set to_out [worst [find_timing_paths -path_delay max -from $ports -to [all_outputs]] $period]
    puts $out "in $bus $to_flop $to_latch $to_out $to_gate"
    if {$to_out != "-"} {
      dict for {target target_direction} $buses {
        if {$target_direction != "output"} {
          continue
        }
        set delay [worst [find_timing_paths -path_delay max -from $ports -to [dict get $members $target]] $period]
        if {$delay != "-"} {
          puts $out "through $bus $target $delay"
        }
      }
    }
  } else {
    set from_reg [worst [find_timing_paths -path_delay max -from [all_registers -clock_pins] -to $ports] $period]
    set from_in [worst [find_timing_paths -path_delay max -from $inputs -to $ports] $period]
    puts $out "out $bus $from_reg $from_in"
  }
}
close $out
