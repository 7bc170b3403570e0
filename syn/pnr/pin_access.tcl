# M5 is blocked over the pin column of each macro, so that every pin is entered on M4 from outside
# the macro. A via from M5 into these 24 nm pins needs an M4 end enclosure that comes within 13 nm of
# the macro's own wide M4 supply wires, far below their spacing.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set blocked_layer [$tech findLayer M5]
set depth [ord::microns_to_dbu 0.1]
set keepout [ord::microns_to_dbu 0.2]

proc overlaps {box x0 y0 x1 y1} {
  expr {[$box xMax] > $x0 && [$box xMin] < $x1 && [$box yMax] > $y0 && [$box yMin] < $y1}
}

# power wires and vias of the grid on or above the pin layer
set grid_boxes {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box isVia]} {
        set via [expr {[$box getTechVia] ne "NULL" ? [$box getTechVia] : [$box getBlockVia]}]
        if {[[$via getTopLayer] getName] ni {M5 M6}} {
          continue
        }
      } elseif {[[$box getTechLayer] getName] ne "M5"} {
        continue
      }
      lappend grid_boxes [list [$net getName] $box]
    }
  }
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # pin column over the whole height, clock pins included
  set bounds [$inst getBBox]
  set y0 [$bounds yMin]
  set y1 [$bounds yMax]
  set x0 {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$x0 eq ""} {
      set x0 [$box xMin]
      set x1 [$box xMax]
    } else {
      set x0 [expr {min($x0, [$box xMin])}]
      set x1 [expr {max($x1, [$box xMax])}]
    }
  }
  if {$x0 == [$bounds xMin]} {
    set x1 [expr {$x0 + $depth}]
  } elseif {$x1 == [$bounds xMax]} {
    set x0 [expr {$x1 - $depth}]
  } else {
    error "[$inst getName]: the pins are not on the left or right edge"
  }

  # no grid wire or via over the pins or close beside them
  foreach item $grid_boxes {
    lassign $item net box
    if {[overlaps $box [expr {$x0 - $keepout}] $y0 [expr {$x1 + $keepout}] $y1]} {
      error "[$inst getName]: $net grid shape at x [ord::dbu_to_microns [$box xMin]] um lies over the pin column"
    }
  }

  odb::dbObstruction_create $block $blocked_layer $x0 $y0 $x1 $y1
  puts "pin access of [$inst getName]: M5 blocked over x [ord::dbu_to_microns $x0] to\
    [ord::dbu_to_microns $x1] um, y [ord::dbu_to_microns $y0] to [ord::dbu_to_microns $y1] um"
}
