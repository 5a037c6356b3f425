# Way RAM macros of kn_data_bank, placed as one array (MACRO_PLACEMENT_TCL)

# Channel between two facing stacks
set channel_width 24.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr {2.0 * $halo_x}]
set gap_y [expr {2.0 * $halo_y}]

# Macros by column and way
set macros [dict create]
set macro_count 0
set master {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_way\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} $name -> way column]} {
    error "kn_data_bank_macros: unexpected macro $name"
  }
  dict set macros $column $way $name
  incr macro_count
  set master [$inst getMaster]
}
set columns [lsort -integer [dict keys $macros]]
set ways [lsort -integer [dict keys [dict get $macros [lindex $columns 0]]]]
set stack_height [expr {[llength $ways] / 2}]
if {[llength $columns] * [llength $ways] != $macro_count || [llength $ways] % 2 != 0} {
  error "kn_data_bank_macros: expected the same even number of ways in every column"
}

# Array size
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]
set group_width [expr {2 * $macro_width + $channel_width}]
set array_width [expr {[llength $columns] * $group_width + ([llength $columns] - 1) * $gap_x}]
set array_height [expr {$stack_height * $macro_height + ($stack_height - 1) * $gap_y}]

# Centre of the core
set core [$block getCoreArea]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
if {$array_width + 2 * $gap_x > $core_width || $array_height + 2 * $gap_y > $core_height} {
  error [format "kn_data_bank_macros: array of %.1f x %.1f um does not fit the core of %.1f x %.1f um" \
    $array_width $array_height $core_width $core_height]
}
set origin_x [expr {double([$core xMin]) / $dbu + ($core_width - $array_width) / 2}]
set origin_y [expr {double([$core yMin]) / $dbu + ($core_height - $array_height) / 2}]
puts [format "kn_data_bank_macros: %d macros in %.1f x %.1f um at (%.1f, %.1f)" \
  $macro_count $array_width $array_height $origin_x $origin_y]

# Each 256-bit column of the ways gets a channel for its multiplexer and write
# data, with ways 0 to 7 on its left and 8 to 15 on its right, all pins facing
# it. Every second row is flipped upside down so that the clock pins, at a top
# corner of each macro, meet in groups of four and the tree sees a regular grid.
foreach column $columns {
  set group_x [expr {$origin_x + $column * ($group_width + $gap_x)}]
  foreach way $ways {
    set right [expr {$way >= $stack_height}]
    set row [expr {$way % $stack_height}]
    set flipped [expr {$row % 2}]
    set y [expr {$origin_y + $row * ($macro_height + $gap_y)}]
    if {$right} {
      set x [expr {$group_x + $macro_width + $channel_width}]
      set orientation [expr {$flipped ? "MX" : "R0"}]
    } else {
      set x $group_x
      set orientation [expr {$flipped ? "R180" : "MY"}]
    }
    place_macro -macro_name [dict get $macros $column $way] -location [list $x $y] \
      -orientation $orientation
  }
}
