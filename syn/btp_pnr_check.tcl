# =============================================================================
# btp_pnr_check.tcl : cells, area and routed nets of a layout
# =============================================================================

read_db $::env(BTP_ODB)
set block [ord::get_db_block]

# Cells and macros, without taps and fillers
set cells  0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { [string match BLOCK* $type] } {
    incr macros
  } elseif { [string match CORE* $type] && $type ni {CORE_SPACER CORE_WELLTAP} } {
    incr cells
  }
}

# Die area in square microns
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]
set area  [expr { double([$die dx]) * [$die dy] / ($dbu * $dbu) }]

# Signal nets with two or more pins and no routed wire
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# Signal ports, for the port delay check
foreach bterm [$block getBTerms] {
  if { [[$bterm getNet] getSigType] ni {POWER GROUND} } {
    puts "port [$bterm getIoType] [$bterm getName]"
  }
}

puts "cells $cells"
puts "macros $macros"
puts [format "die_area_um2 %.1f" $area]
puts "signal_nets $nets"
puts "unrouted_nets $unrouted"
