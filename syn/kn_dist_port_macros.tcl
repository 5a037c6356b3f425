# RAM macros of a request port (kn_dist_port), placed as one cluster in the
# middle of the core (MACRO_PLACEMENT_TCL)

# Channel between the pin edges of a facing pair, and the gap between the
# backs of two pairs and between the rows
set channel_width 14.0
set back_gap 4.0
set row_gap 30.0
# Origins on a grid of M3, M4 and M5 tracks, so that the macro pins stay on
# the block's tracks
set grid 0.144

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc snap {value grid} {
  return [expr {round($value / $grid) * $grid}]
}

# Macros in name order, with the data RAM columns in column order
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]
set count [llength $names]
if {$count == 0} {
  error "kn_dist_port_macros: no macros"
}

# Width of a row of pairs
set macro_width 0.0
set macro_height 0.0
foreach name $names {
  set master [[$block findInst $name] getMaster]
  set macro_width [expr {max($macro_width, double([$master getWidth]) / $dbu)}]
  set macro_height [expr {max($macro_height, double([$master getHeight]) / $dbu)}]
}
set pair_width [expr {2 * $macro_width + $channel_width}]
set row_pairs [expr {int(ceil($count / 4.0))}]
set row_width [expr {$row_pairs * $pair_width + ($row_pairs - 1) * $back_gap}]
set rows [expr {int(ceil(double($count) / (2 * $row_pairs)))}]
set cluster_height [expr {$rows * $macro_height + ($rows - 1) * $row_gap}]

set core [$block getCoreArea]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
if {$row_width + 20 > $core_width || $cluster_height + 20 > $core_height} {
  error [format "kn_dist_port_macros: cluster of %.1f x %.1f um does not fit the core of %.1f x %.1f um" \
    $row_width $cluster_height $core_width $core_height]
}
set origin_x [expr {double([$core xMin]) / $dbu + ($core_width - $row_width) / 2}]
set origin_y [expr {double([$core yMin]) / $dbu + ($core_height - $cluster_height) / 2}]
puts [format "kn_dist_port_macros: %d macros in %d rows of %.1f x %.1f um at (%.1f, %.1f)" \
  $count $rows $row_width $cluster_height $origin_x $origin_y]

# In each pair the left macro is mirrored so that both pin edges face the
# channel between them
set index 0
foreach name $names {
  set row [expr {$index / (2 * $row_pairs)}]
  set pair [expr {($index % (2 * $row_pairs)) / 2}]
  set right [expr {$index % 2}]
  set x [expr {$origin_x + $pair * ($pair_width + $back_gap)}]
  if {$right} {
    set x [expr {$x + $macro_width + $channel_width}]
    set orientation R0
  } else {
    set orientation MY
  }
  set y [expr {$origin_y + $row * ($macro_height + $row_gap)}]
  place_macro -macro_name $name -location [list [snap $x $grid] [snap $y $grid]] \
    -orientation $orientation
  incr index
}
