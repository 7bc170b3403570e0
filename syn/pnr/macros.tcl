# the macro pins are on their left edge, and a row of abutting macros left them a channel too narrow
# for the router, so the macros stand in one column at the right edge of the core with their pins
# facing the cells
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set core [$block getCoreArea]
set gap [ord::microns_to_dbu 3]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# M4 wires must stay on their tracks and the pins are entered on M4 from the side, so every pin must
# lie on an M4 track. The pins share one column and a multiple of the track pitch, so the first pin
# decides. The column is kept on the M5 grid as well.
proc first_signal_pin {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL"} {
      set box [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
      return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
    }
  }
  error "macro [$master getName] has no signal pin"
}

proc track_at_or_below {tracks value} {
  set best [lindex $tracks 0]
  foreach track $tracks {
    if {$track <= $value} {
      set best $track
    }
  }
  return $best
}

set columns [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set rows [[$block findTrackGrid [$tech findLayer M4]] getGridY]

# column height, then centered on the core
set column [expr {([llength $macros] - 1) * $gap}]
foreach inst $macros {
  set column [expr {$column + [[$inst getMaster] getHeight]}]
}
set y [expr {([$core yMin] + [$core yMax] - $column) / 2}]

foreach inst $macros {
  set master [$inst getMaster]
  lassign [first_signal_pin $master] pin_x pin_y
  set x [expr {[track_at_or_below $columns [expr {[$core xMax] - [$master getWidth] + $pin_x}]] - $pin_x}]
  set y [expr {[track_at_or_below $rows [expr {$y + $pin_y}]] - $pin_y}]
  place_macro -macro_name [$inst getName] -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]] \
    -orientation R0
  set y [expr {$y + [$master getHeight] + $gap}]
}
