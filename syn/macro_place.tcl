# Register-file macros go in rows inside the core, 10 um apart and at least 30 um from its edges.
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

# ROWS
set x [expr {$core_left + $margin}]
set y [expr {$core_bottom + $margin}]
set row_height 0.0
foreach macro $macros {
  lassign $macro name master
  set width  [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  if {$x + $width > $core_right - $margin} {
    set x [expr {$core_left + $margin}]
    set y [expr {$y + $row_height + $gap}]
    set row_height 0.0
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set x [expr {$x + $width + $gap}]
  set row_height [expr {max($row_height, $height)}]
}
