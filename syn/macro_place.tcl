# macros in columns from the right edge of the core inwards, pins facing the core
#
# Columns stand apart by the strip in front of their pins, which config.mk keeps free of rows.
set pitch 0.048
set channel 12.0
set row_gap 2.0

proc snap_down {value pitch} {
  return [expr {floor($value / $pitch + 1e-6) * $pitch}]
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
  set x [snap_down [expr {$column_right - $width}] $pitch]
  set y [snap_down [expr {$top - $height}] $pitch]
  if {$x - $channel < $core_left} {
    error "macro $name does not fit in the core"
  }
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
  [$block findInst $name] setPlacementStatus FIRM
  set column_width [expr {max($column_width, $column_right - $x)}]
  set top [expr {$y - $row_gap}]
}
