# macros in columns from the right edge of the core inwards, pins facing the core
#
# Columns stand apart by the strip in front of their pins, which config.mk keeps free of rows.
# Origins lie on the 48 nm track pitch in y, which centres every pin on an M4 track, and half
# that pitch off the M5 tracks in x, so that no M5 track runs over the pin edge.
set pitch 0.048
set channel 12.0
set row_gap 2.0

proc snap_down {value pitch} {
  return [expr {floor($value / $pitch + 1e-6) * $pitch}]
}

# Block the gap between a macro's pin edge and its obstruction on the pin layer, from one spacing
# past the pins. The obstruction of fakeregfile_128x64 on M4 starts 0.1 um inside the pin edge,
# and the router put access wires and vias into that gap, against the macro's own power straps.
# The block alone does not clear the faults at those pins.
proc block_pin_gap {block inst} {
  set master [$inst getMaster]
  lassign [$inst getLocation] origin_x origin_y
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    set pin_edge -1
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] in {POWER GROUND}} {
        continue
      }
      foreach mpin [$mterm getMPins] {
        foreach pin_box [$mpin getGeometry] {
          if {[[$pin_box getTechLayer] getName] eq [$layer getName] && [$pin_box xMin] == 0} {
            set pin_edge [expr {max($pin_edge, [$pin_box xMax])}]
          }
        }
      }
    }
    set start [expr {$pin_edge + [$layer getSpacing]}]
    if {$pin_edge >= 0 && [$box xMin] > $start} {
      odb::dbObstruction_create $block $layer [expr {$origin_x + $start}] \
        [expr {$origin_y + [$box yMin]}] [expr {$origin_x + [$box xMin]}] [expr {$origin_y + [$box yMax]}]
    }
  }
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

# widest first, then by name
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$inst getName] [expr {double([$master getWidth]) / $dbu}] \
                      [expr {double([$master getHeight]) / $dbu}]]
  }
}
set macros [lsort -index 0 $macros]
set macros [lsort -real -decreasing -index 1 $macros]

set column_right $core_right
set column_width 0.0
set top $core_top
foreach macro $macros {
  lassign $macro name width height
  if {$top - $height < $core_bottom} {
    set column_right [expr {$column_right - $column_width - $channel}]
    set column_width 0.0
    set top $core_top
  }
  set x [expr {[snap_down [expr {$column_right - $width - $pitch / 2}] $pitch] + $pitch / 2}]
  set y [snap_down [expr {$top - $height}] $pitch]
  if {$x - $channel < $core_left} {
    error "macro $name does not fit in the core"
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
  set inst [$block findInst $name]
  $inst setPlacementStatus FIRM
  block_pin_gap $block $inst
  set column_width [expr {max($column_width, $column_right - $x)}]
  set top [expr {$y - $row_gap}]
}
