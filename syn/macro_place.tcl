# Register-file macros go in rows inside the core, CAR_MACRO_GAP apart in a row, rows 10 um apart,
# and at least 30 um from the core's edges.
# Their pins are all on the left edge, so each macro faces a channel of standard cells, never the
# die edge with its ports or the next macro at a fraction of a micron.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left   [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right  [expr {[$core xMax] / double($dbu)}]
set gap $::env(CAR_MACRO_GAP)
set row_gap 10.0
set margin 30.0

# The pins are 0.024 um squares on M4 at the left edge, 0.024 um from the macro's own M4 supply
# straps. Each origin's y lies on a 0.432 um grid, a multiple of the M4 pitch (0.048 um), so every
# pin lies on an M4 track. Its x lies half an M5 pitch off that grid, so that no M5 track runs over
# the pins and the router reaches them along M4. With an M5 track over them the router dropped vias
# onto the pins, whose M4 enclosures reached the straps (39,283 violations left on car_bin_list,
# 1,452 on car_order_group), and with the pins off the M4 tracks car_bin_list had 7,847 M4 spacing
# violations at the pins after three routing passes.
set grid 0.432
set m5_offset 0.024
proc on_grid {value} {
  global grid
  return [expr {ceil($value / $grid - 1e-6) * $grid}]
}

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
    set y [expr {$y + $row_height + $row_gap}]
    set row_height 0.0
  }
  place_macro -macro_name $name -location [list [expr {[on_grid $x] + $m5_offset}] [on_grid $y]] \
    -orientation R0
  set x [expr {[on_grid $x] + $m5_offset + $width + $gap}]
  set row_height [expr {max($row_height, $height)}]
}
