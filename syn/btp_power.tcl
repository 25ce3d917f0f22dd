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
# Power by hierarchy path
# -----------------------------------------------------------------------------
# Each leaf cell is added to every level of its RTL path up to three deep,
# whether synthesis kept that level as a module or flattened it into a dotted
# name, so that a unit reads the same in either case. The row "." holds every
# leaf cell. Each row has the columns of report_power -instances.
#
# A flattened level loses the names of its combinational cells, which
# synthesis renames _123_ in the module that holds them. The units are
# flattened at most into the top or a module right below it, so a renamed
# cell there goes with the level right below its module that holds most of
# the flops, latches and macros that it drives or is driven by, on the path
# that those share. A tie or none leaves the cell on its module's path.
set scene [sta::cmd_scene]

proc name_levels {name} {
  return [split [string map {"\\" ""} $name] "./"]
}

# Path of the cell that holds a pin, empty for a port
proc pin_owner {pin} {
  set name [string map {"\\" ""} [get_full_name $pin]]
  set slash [string last "/" $name]
  if {$slash < 0} {
    return {}
  }
  return [lrange [name_levels [string range $name 0 [expr {$slash - 1}]]] 0 end-1]
}

proc shared_path {paths} {
  set shared [lindex $paths 0]
  foreach path [lrange $paths 1 end] {
    set length 0
    foreach mine $shared theirs $path {
      if {$mine ne $theirs} {
        break
      }
      incr length
    }
    set shared [lrange $shared 0 [expr {$length - 1}]]
  }
  return $shared
}

proc cell_path {cell} {
  set name [string map {"\\" ""} [get_full_name $cell]]
  set slash [string last "/" $name]
  set module [expr {$slash < 0 ? {} : [name_levels [string range $name 0 [expr {$slash - 1}]]]}]
  set leaf [string range $name [expr {$slash + 1}] end]
  if {![regexp {^_[0-9]+_$} $leaf] || [llength $module] > 1} {
    return [lrange [name_levels $name] 0 end-1]
  }

  # Sequential points on either side, grouped by the level below the module
  set depth [llength $module]
  set points {}
  set outputs [get_pins -quiet -of_objects $cell -filter "direction == output"]
  set inputs [get_pins -quiet -of_objects $cell -filter "direction == input"]
  if {[llength $outputs] > 0} {
    set points [concat $points [get_fanout -from $outputs -flat -endpoints_only]]
  }
  if {[llength $inputs] > 0} {
    set points [concat $points [get_fanin -to $inputs -flat -startpoints_only]]
  }
  set groups [dict create]
  foreach point $points {
    set owner [pin_owner $point]
    if {[llength $owner] > $depth && [lrange $owner 0 [expr {$depth - 1}]] eq $module} {
      dict lappend groups [lindex $owner $depth] $owner
    }
  }

  set best {}
  set most 0
  set tied 0
  dict for {level owners} $groups {
    if {[llength $owners] > $most} {
      set best $owners
      set most [llength $owners]
      set tied 0
    } elseif {[llength $owners] == $most} {
      set tied 1
    }
  }
  if {$most == 0 || $tied} {
    return $module
  }
  return [shared_path $best]
}

array set path_power {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set levels [lrange [cell_path $cell] 0 2]
  set power [sta::instance_power $cell $scene]
  set paths [list "."]
  for {set level 1} {$level <= [llength $levels]} {incr level} {
    lappend paths [join [lrange $levels 0 [expr {$level - 1}]] "."]
  }
  foreach path $paths {
    if {![info exists path_power($path)]} {
      set path_power($path) {0 0 0 0}
    }
    set total {}
    foreach old $path_power($path) new $power {
      lappend total [expr {$old + $new}]
    }
    set path_power($path) $total
  }
}
puts "Paths"
foreach path [lsort [array names path_power]] {
  lassign $path_power($path) internal switching leakage total
  puts [format "%14.6e %14.6e %14.6e %14.6e %s" $internal $switching $leakage $total $path]
}

# -----------------------------------------------------------------------------
# Power by register and clock gate
# -----------------------------------------------------------------------------
# Each row has the columns of report_power -instances.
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
