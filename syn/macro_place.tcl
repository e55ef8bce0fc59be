# RAM macros go in rows inside the core, 10 um apart and at least 30 um from its edges.
# Their pins are all on the left edge, so each macro faces a channel of standard cells, never the
# die edge with its ports or the next macro at a fraction of a micron.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left   [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right  [expr {[$core xMax] / double($dbu)}]
set gap 10.0
set margin 30.0

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] [$inst getMaster]]
  }
}
set macros [lsort -index 0 -dictionary $macros]

# The one-port SRAMs are five times the height of the register files, so they take rows of their
# own along the bottom, and the register files keep rows of their own height above them.
set tall_height 100.0
set tall {}
set short {}
foreach macro $macros {
  if {[[lindex $macro 1] getHeight] / double($dbu) > $tall_height} {
    lappend tall $macro
  } else {
    lappend short $macro
  }
}

# ROWS
# Places the macros in rows from height y up, between left and right, and gives the height where
# the next row may start.
proc place_rows {macros y left right margin gap dbu} {
  set x [expr {$left + $margin}]
  set row_height 0.0
  foreach macro $macros {
    lassign $macro name master
    set width  [expr {[$master getWidth] / double($dbu)}]
    set height [expr {[$master getHeight] / double($dbu)}]
    if {$x + $width > $right - $margin} {
      set x [expr {$left + $margin}]
      set y [expr {$y + $row_height + $gap}]
      set row_height 0.0
    }
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $gap}]
    set row_height [expr {max($row_height, $height)}]
  }
  return [expr {$y + $row_height + $gap}]
}

set y [expr {$core_bottom + $margin}]
if {[llength $tall] > 0} {
  set y [place_rows $tall $y $core_left $core_right $margin $gap $dbu]
}
place_rows $short $y $core_left $core_right $margin $gap $dbu
