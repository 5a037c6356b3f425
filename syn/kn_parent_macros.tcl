# Blocks of a parent in rows from the lower left corner of the core, unturned.
# A block's pins lie on its own routing tracks, so its origin goes on a 2.16 um
# grid from the die origin (a multiple of the M2 to M5 pitches and of the row
# height), where they meet the parent's tracks.
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set grid 2.16
set gap 4.32
set core [$block getCoreArea]
set core_right [expr {double([$core xMax]) / $dbu}]
set start_x [expr {ceil((double([$core xMin]) / $dbu + $gap) / $grid) * $grid}]
set x $start_x
set y [expr {ceil((double([$core yMin]) / $dbu + $gap) / $grid) * $grid}]
set row_height 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [string match fake* [$master getName]]} {
    continue
  }
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {$x > $start_x && $x + $width + $gap > $core_right} {
    set x $start_x
    set y [expr {ceil(($y + $row_height + $gap) / $grid) * $grid}]
    set row_height 0.0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set x [expr {ceil(($x + $width + $gap) / $grid) * $grid}]
  set row_height [expr {max($row_height, $height)}]
}
