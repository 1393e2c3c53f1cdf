# ============================================================================
# macro_columns.tcl : RAM macros in back-to-back columns on the M4 pitch
# ============================================================================

# The macros of the RAM-heavy parts carry their signal pins on one edge and
# M4 power pins across their whole width. They are placed in pairs of
# columns, power edge against power edge, so that every pin edge faces a
# channel of standard cells. Each pair is given an equal share of the core
# width.
#
# The pins of fakeregfile_128x64 are 0.024 um wide and end 0.024 um short of
# its power pins. Where an M5 track runs over a pin, the router reaches the
# pin by a via whose M4 landing comes too near the power pin, and nearly
# every such pin ends as a spacing fault. Each macro is therefore moved so
# that its pin edge lies midway between two M5 tracks, and its bottom edge
# onto a whole M4 pitch so that the pins lie on M4 tracks.
#
# Of the two M5 tracks beside a pin, the one over the macro still gave a
# via whose M4 landing reached the power pins, wherever the other end of
# the net lay beyond the pin edge. That track is blocked on M5 along each
# macro, so that every pin is reached from the track outside it.

set block     [ord::get_db_block]
set dbu       [$block getDbUnitsPerMicron]
set core      [$block getCoreArea]
set core_lx   [expr {[$core xMin] / double($dbu)}]
set core_ly   [expr {[$core yMin] / double($dbu)}]
set core_ux   [expr {[$core xMax] / double($dbu)}]
set core_uy   [expr {[$core yMax] / double($dbu)}]

set stack_gap    0.960
set back_gap     0.216
set edge_room    8.0

proc snap {value pitch {offset 0.0}} {
  return [expr {round(($value - $offset) / $pitch) * $pitch + $offset}]
}

proc track_pattern {block dbu layer_name direction} {
  set layer [[[ord::get_db] getTech] findLayer $layer_name]
  set grid  [$block findTrackGrid $layer]
  if {$direction eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  return [list [expr {[lindex $lines 0] / double($dbu)}] \
               [expr {([lindex $lines 1] - [lindex $lines 0]) / double($dbu)}]]
}

lassign [track_pattern $block $dbu M5 x] m5_origin m5_pitch
lassign [track_pattern $block $dbu M4 y] m4_origin m4_pitch
set pin_width    0.024
set pin_offset_y 0.060
set m5_layer     [[[ord::get_db] getTech] findLayer M5]
set m5_width     [expr {[$m5_layer getWidth] / double($dbu)}]

# Macros, tallest first
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set master [$inst getMaster]
    lappend macros [list [$inst getName] \
                         [expr {[$master getWidth] / double($dbu)}] \
                         [expr {[$master getHeight] / double($dbu)}]]
  }
}
set macros [lsort -real -decreasing -index 2 [lsort -index 0 $macros]]

# Fill columns from the bottom up
set usable  [expr {$core_uy - $core_ly - 2 * $edge_room}]
set columns {}
set column  {}
set height  0.0
foreach macro $macros {
  set macro_height [lindex $macro 2]
  if {[llength $column] > 0 && $height + $stack_gap + $macro_height > $usable} {
    lappend columns [list $height $column]
    set column {}
    set height 0.0
  }
  if {[llength $column] > 0} {
    set height [expr {$height + $stack_gap}]
  }
  lappend column $macro
  set height [expr {$height + $macro_height}]
}
if {[llength $column] > 0} {
  lappend columns [list $height $column]
}

# Pairs of columns across the core
set pairs [expr {([llength $columns] + 1) / 2}]
set share [expr {($core_ux - $core_lx) / $pairs}]
for {set index 0} {$index < [llength $columns]} {incr index} {
  lassign [lindex $columns $index] height column
  set pair   [expr {$index / 2}]
  set centre [expr {$core_lx + $share * ($pair + 0.5)}]
  set y      [expr {$core_ly + ($core_uy - $core_ly - $height) / 2}]

  foreach macro $column {
    lassign $macro name width macro_height
    set between [expr {$m5_origin + $m5_pitch / 2}]
    if {$index % 2 == 0} {
      set pin_centre  [expr {$centre - $back_gap / 2 - $width + $pin_width / 2}]
      set x           [expr {[snap $pin_centre $m5_pitch $between] - $pin_width / 2}]
      set inner_track [expr {$x + $pin_width / 2 + $m5_pitch / 2}]
      set orientation R0
    } else {
      set pin_centre  [expr {$centre + $back_gap / 2 + $width - $pin_width / 2}]
      set x           [expr {[snap $pin_centre $m5_pitch $between] + $pin_width / 2 - $width}]
      set inner_track [expr {$x + $width - $pin_width / 2 - $m5_pitch / 2}]
      set orientation MY
    }
    set bottom [snap $y $m4_pitch [expr {$m4_origin - $pin_offset_y}]]
    place_macro -macro_name $name -location [list $x $bottom] \
      -orientation $orientation -exact

    # M5 track over the pins
    odb::dbObstruction_create $block $m5_layer \
      [expr {round(($inner_track - $m5_width / 2) * $dbu)}] [expr {round($bottom * $dbu)}] \
      [expr {round(($inner_track + $m5_width / 2) * $dbu)}] \
      [expr {round(($bottom + $macro_height) * $dbu)}]
    set y [expr {$y + $macro_height + $stack_gap}]
  }
}
