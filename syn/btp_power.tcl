# =============================================================================
# btp_power.tcl : dynamic power of the netlist from its own activity
# =============================================================================

foreach lib $::env(BTP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BTP_NETLIST)
link_design btp_top
read_sdc $::env(BTP_SDC)

read_vcd -scope btp_power_replay_tb/u_dut $::env(BTP_ACTIVITY)
report_activity_annotation

# -----------------------------------------------------------------------------
# Annotated nets and flop outputs
# -----------------------------------------------------------------------------
# Every leaf output pin drives one net. A pin counts as annotated when its
# activity comes from the simulation file, not from propagation or defaults.
set nets 0
set nets_annotated 0
set flops 0
set flops_annotated 0
set macros {}
array set register_cells {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {[string match fakeram* $ref]} {
    lappend macros $cell
  }
  set flop [string match DFF* $ref]

  # Flops are summed by register and clock gates by instance, each named by
  # its hierarchy without bit or generate indices
  if {$flop || [string match ICG* $ref]} {
    set name [get_full_name $cell]
    if {$flop} {
      regsub {\$_.*$} $name {} name
    }
    regsub -all {\[[0-9]+\]} $name {} name
    lappend register_cells([expr {$flop ? "flops" : "gates"}]:$name) $cell
  }

  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == output"] {
    set origin [lindex [get_property $pin activity] 2]
    set annotated [expr {$origin eq "vcd" || $origin eq "saif"}]
    incr nets
    incr nets_annotated $annotated
    if {$flop} {
      incr flops
      incr flops_annotated $annotated
    }
  }
}

puts "annotated nets $nets_annotated of $nets"
puts "annotated flop outputs $flops_annotated of $flops"

# -----------------------------------------------------------------------------
# Power by group and by unit
# -----------------------------------------------------------------------------
puts "Groups"
report_power -digits 6

# Top-level units, each FIR engine and the RAM macros. The FIR array's row
# includes its engines.
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
  }
}
puts "Units"
report_power -instances $units -digits 6

# Synthesis may flatten the FIR array, whose engines then sit at the top
set engines {}
foreach cell [concat [get_cells -quiet u_fir/*] [get_cells -quiet u_fir.*]] {
  if {[get_property $cell is_hierarchical] && [string match *u_engine [get_full_name $cell]]} {
    lappend engines $cell
  }
}
puts "Engines"
if {[llength $engines] > 0} {
  report_power -instances $engines -digits 6
}

puts "Macros"
if {[llength $macros] > 0} {
  report_power -instances $macros -digits 6
}

# -----------------------------------------------------------------------------
# Power by register and clock gate
# -----------------------------------------------------------------------------
# Each row has the columns of report_power -instances.
set scene [sta::cmd_scene]
array set register_power {}
foreach name [array names register_cells] {
  set sum {0 0 0 0}
  foreach cell $register_cells($name) {
    set power [sta::instance_power $cell $scene]
    set total {}
    foreach old $sum new $power {
      lappend total [expr {$old + $new}]
    }
    set sum $total
  }
  set register_power($name) $sum
}
puts "Registers"
foreach name [lsort [array names register_power]] {
  lassign $register_power($name) internal switching leakage total
  puts [format "%14.6e %14.6e %14.6e %14.6e %s" $internal $switching $leakage $total \
          [string map {" " "_"} $name]]
}
puts "End"
