# ============================================================================
# signoff.tcl : sign-off figures of a finished layout
# ============================================================================

set block   [ord::get_db_block]
set report  [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set digits  2

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set logic_cells 0
set macros      0
set logic_area  0.0
set macro_area  0.0
set dbu         [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {$type in {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL}} {
    incr logic_cells
    set logic_area [expr {$logic_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

puts $report "section design"
puts $report [format "cells %d" $logic_cells]
puts $report [format "cell_area_um2 %.2f" $logic_area]
puts $report [format "macros %d" $macros]
puts $report [format "macro_area_um2 %.2f" $macro_area]
puts $report [format "die_area_um2 %.2f" $die_area]

# ----------------------------------------------------------------------------
# Worst slack per corner
# ----------------------------------------------------------------------------
# Slack is in the time unit of the first library read (ps on this platform).
puts $report "section timing"
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack $min_max -scene $corner]
    puts $report [format "corner %s %s %.*f" $corner $check $digits $slack]
  }
}

# ----------------------------------------------------------------------------
# Ports and their constraints
# ----------------------------------------------------------------------------
puts $report "section ports"
foreach bterm [$block getBTerms] {
  set net [$bterm getNet]
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  puts $report [format "port %s %s" [string tolower [$bterm getIoType]] [$bterm getName]]
}
write_sdc $::env(REPORTS_DIR)/6_signoff.sdc

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted    {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "section routing"
puts $report [format "signal_nets %d" $signal_nets]
puts $report [format "unrouted_nets %d" [llength $unrouted]]
foreach name [lrange $unrouted 0 19] {
  puts $report [format "unrouted %s" $name]
}

puts $report "end"
close $report
