# the macro pins are on their left edge, and a row of abutting macros left them a channel too narrow
# for the router, so the macros stand in one column at the right edge of the core with their pins
# facing the cells
set block [ord::get_db_block]
set core [$block getCoreArea]
set gap [ord::microns_to_dbu 3]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# column height, then centered on the core
set column [expr {[llength $macros] - 1}]
set column [expr {$column * $gap}]
foreach inst $macros {
  set column [expr {$column + [[$inst getMaster] getHeight]}]
}
set y [expr {([$core yMin] + [$core yMax] - $column) / 2}]

foreach inst $macros {
  set master [$inst getMaster]
  set x [expr {[$core xMax] - [$master getWidth]}]
  place_macro -macro_name [$inst getName] -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]] \
    -orientation R0
  set y [expr {$y + [$master getHeight] + $gap}]
}
