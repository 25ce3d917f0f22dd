# =============================================================================
# constraint.sdc : 440 MHz core clock and port-delay budgets
# =============================================================================

set clock_period      2272
set clock_uncertainty 20
set block_input_max   450
set block_input_min   50
set block_output_max  450
set block_output_min  50
set unit_hold         25

create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks core_clock]

set design      [current_design]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# -----------------------------------------------------------------------------
# Reference of the port delays
# -----------------------------------------------------------------------------
# The flops across a unit's ports sit on the same clock tree, so its port
# delays are taken from the clock at a register of the unit: the first
# ungated register by name, or the first register by name in a unit whose
# registers are all gated. A clock-gate pin would sit a gate and a local tree
# ahead of every flop. A hierarchical netlist before placement has an ideal
# clock and no leaf pin on the clock net, and is timed from the clock port.
set leaf_sinks 0
set ungated {}
foreach pin [get_pins -quiet -of_objects [get_nets -quiet clk]] {
  if {[get_property $pin is_hierarchical] || [get_property $pin direction] != "input"} {
    continue
  }
  incr leaf_sinks
  if {[get_property $pin is_register_clock]} {
    lappend ungated [get_full_name $pin]
  }
}
set reference {}
if {[llength $ungated] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $ungated] 0]]]
} elseif {$leaf_sinks > 0} {
  set gated [lmap pin [all_registers -edge_triggered -clock_pins] {get_full_name $pin}]
  set reference [list -reference_pin [get_pins [lindex [lsort $gated] 0]]]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The block's own ports get the delays of the chip around it.
if {$design == "btp_top"} {
  set_input_delay  -max $block_input_max  -clock core_clock {*}$reference $data_inputs
  set_input_delay  -min $block_input_min  -clock core_clock {*}$reference $data_inputs
  set_output_delay -max $block_output_max -clock core_clock {*}$reference [all_outputs]
  set_output_delay -min $block_output_min -clock core_clock {*}$reference [all_outputs]
} else {
  # Each port of a layout unit has an arrival budget in ps after the clock edge
  # (btp_budgets.tsv). An input is given it as its input delay, and an output
  # must reach its port by it. The budgets of the two ends of every connection
  # leave the wire between the units its share of the cycle. Every output
  # changes no earlier than unit_hold after the edge, which every input assumes.
  regsub {^btp_(pnr_)?} $design {} unit
  set budget_file $::env(BTP_BUDGETS)
  set budget_channel [open $budget_file r]
  set budgets {}
  foreach line [split [read $budget_channel] "\n"] {
    set fields [split $line "\t"]
    if {[llength $fields] == 4 && [lindex $fields 0] == $unit} {
      dict set budgets [lindex $fields 1],[lindex $fields 2] [lindex $fields 3]
    }
  }
  close $budget_channel

  foreach port [concat $data_inputs [all_outputs]] {
    set name [get_full_name $port]
    regsub {\[[0-9]+\]$} $name {} bus
    set direction [expr {[get_property $port direction] == "input" ? "in" : "out"}]
    if {![dict exists $budgets $direction,$bus]} {
      error "no port budget for $unit $direction $bus in $budget_file"
    }
    set arrival [dict get $budgets $direction,$bus]
    if {$direction == "in"} {
      set_input_delay -max $arrival -clock core_clock {*}$reference $port
      set_input_delay -min $unit_hold -clock core_clock {*}$reference $port
    } else {
      set_output_delay -max [expr {$clock_period - $arrival}] -clock core_clock {*}$reference $port
      set_output_delay -min [expr {-$unit_hold}] -clock core_clock {*}$reference $port
    }
  }
}
