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

# The one-port SRAMs are five times the height of the register files, so they take a row of their
# own along the bottom, and the register files keep rows of their own height beside and above it.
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

# TRACKS
# In car_bin_list every macro's left edge sits 0.030 um right of an M5 track and 0.021 um right of
# an M3 track. In its first layouts with the tail tables on SRAMs the router left about 125
# violations at the pins of each register file with an M5 track 0.006 um left of its edge or an
# M3 track 0.003 um right of it, and none or one at those placed as here. Every other unit keeps
# the positions of the rows as they fall.
set align [expr {$::env(DESIGN_NAME) eq "car_bin_list"}]
set grids {}
if {$align} {
  foreach {layer offset} {M5 0.030 M3 0.021} {
    set xs [[$block findTrackGrid [[ord::get_db_tech] findLayer $layer]] getGridX]
    lappend grids [lindex $xs 0] [expr {[lindex $xs 1] - [lindex $xs 0]}] \
      [expr {round($offset * $dbu)}]
  }
}

# Moves x right to the first position that lies its offset right of a track of every grid
proc on_tracks {x dbu grids} {
  if {[llength $grids] == 0} {
    return $x
  }
  set pos [expr {round($x * $dbu)}]
  set moved 1
  while {$moved} {
    set moved 0
    foreach {origin pitch offset} $grids {
      set phase [expr {($pos - $origin - $offset) % $pitch}]
      if {$phase != 0} {
        set pos [expr {$pos + $pitch - $phase}]
        set moved 1
      }
    }
  }
  return [expr {$pos / double($dbu)}]
}

# ROWS
# Places the macros in rows from height y up, each row ending before right. A row starts at first
# while it stays below top, which is beside a band of taller macros, and at left above that band.
# Gives the height where the next row may start, and the last row's height, top and free x.
proc place_rows {macros y first top left right gap dbu grids} {
  set x [on_tracks $first $dbu $grids]
  set row_height 0.0
  foreach macro $macros {
    lassign $macro name master
    set width  [expr {[$master getWidth] / double($dbu)}]
    set height [expr {[$master getHeight] / double($dbu)}]
    set x [on_tracks $x $dbu $grids]
    if {$x + $width > $right} {
      set y [expr {$y + $row_height + $gap}]
      set row_height 0.0
      if {$y + $height <= $top} {
        set x [on_tracks $first $dbu $grids]
      } else {
        set y [expr {max($y, $top + $gap)}]
        set x [on_tracks $left $dbu $grids]
      }
    }
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $gap}]
    set row_height [expr {max($row_height, $height)}]
  }
  return [list [expr {$y + $row_height + $gap}] $y [expr {$y + $row_height}] $x]
}

# The register files fill the rows beside the SRAMs first, then full rows above them
set left  [expr {$core_left + $margin}]
set right [expr {$core_right - $margin}]
set y [expr {$core_bottom + $margin}]
set first $left
set top $y
if {[llength $tall] > 0} {
  lassign [place_rows $tall $y $left $y $left $right $gap $dbu $grids] next y top first
}
place_rows $short $y $first $top $left $right $gap $dbu $grids
