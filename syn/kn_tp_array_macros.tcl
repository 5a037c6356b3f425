# Tag and RRIP RAM macros of kn_tp_array, placed as stacks around channels
# (MACRO_PLACEMENT_TCL)

# Channel between two stacks whose pins face each other
set channel_width 16.0
# Macros of one stack
set stack_rows 4
# Rows go on the 2.16 um grid from the die origin, as in
# syn/kn_parent_macros.tcl, so that the pins, all on M4, stay on its tracks
set grid 2.16

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

proc snap {value grid} {
  return [expr {ceil($value / $grid - 1e-6) * $grid}]
}

# Macros by way and row. The RRIP RAM takes the place of a seventeenth way.
set rams [dict create]
set macro_count 0
set master {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp {u_tag_ram\.g_way\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\]} $name -> way row]} {
    dict set rams $way $row $name
  } elseif {[regexp {u_rrip_ram\..*g_row\\?\[(\d+)\\?\]} $name -> row]} {
    dict set rams rrip $row $name
  } else {
    error "kn_tp_array_macros: unexpected macro $name"
  }
  incr macro_count
  set master [$inst getMaster]
}
set ways [lsort -integer [lsearch -all -inline -not [dict keys $rams] rrip]]
foreach way [concat $ways rrip] {
  if {[dict size [dict get $rams $way]] != 2} {
    error "kn_tp_array_macros: expected two macro rows for $way"
  }
}
if {[llength $ways] % ($stack_rows) != 0} {
  error "kn_tp_array_macros: [llength $ways] ways do not fill stacks of $stack_rows rows"
}

# Stacks stand back to back in pairs, and a channel of standard cells runs
# between the pairs and along both core edges, so every macro turns its pins
# (all on one long edge) toward a channel. A way keeps its two macros one above
# the other, and every second row is flipped so that the clock and address pins
# of the way meet in the gap between its two macros. The RRIP macros form a
# short pair in the middle, which leaves a gap across the array for the
# horizontal wires between channels.
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]
set row_pitch [snap [expr {$macro_height + 2 * $halo_y}] $grid]
set back_pitch [expr {$macro_width + 2 * $halo_x}]
set pair_pitch [expr {$back_pitch + $macro_width + $channel_width}]
set way_stacks [expr {[llength $ways] * 2 / $stack_rows}]
set pair_count [expr {$way_stacks / 2 + 1}]
set array_width [expr {($pair_count - 1) * $pair_pitch + $back_pitch + $macro_width}]
set array_height [expr {($stack_rows - 1) * $row_pitch + $macro_height}]

set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set margin_x [expr {($core_width - $array_width) / 2}]
set margin_y [expr {($core_height - $array_height) / 2}]
if {$margin_x < $channel_width / 2 || $margin_y < $channel_width / 2} {
  error [format "kn_tp_array_macros: array of %.1f x %.1f um leaves too little of the core of %.1f x %.1f um" \
    $array_width $array_height $core_width $core_height]
}
set origin_x [expr {$core_left + $margin_x}]
set origin_y [snap [expr {$core_bottom + $margin_y}] $grid]
puts [format "kn_tp_array_macros: %d macros in %.1f x %.1f um at (%.2f, %.2f), %d pairs of stacks" \
  $macro_count $array_width $array_height $origin_x $origin_y $pair_count]

# Way stacks fill the pairs left to right, skipping the middle pair
set middle [expr {$pair_count / 2}]
set slot 0
foreach way $ways {
  set stack [expr {$slot / ($stack_rows / 2)}]
  set pair [expr {$stack / 2}]
  if {$pair >= $middle} {
    incr pair
  }
  set right [expr {$stack % 2}]
  set first_row [expr {2 * ($slot % ($stack_rows / 2))}]
  dict set place $way [list $pair $right $first_row]
  incr slot
}
dict set place rrip [list $middle 0 [expr {$stack_rows / 2 - 1}]]

dict for {way spot} $place {
  lassign $spot pair right first_row
  set x [expr {$origin_x + $pair * $pair_pitch + $right * $back_pitch}]
  foreach row {0 1} {
    set stack_row [expr {$first_row + $row}]
    set y [expr {$origin_y + $stack_row * $row_pitch}]
    if {$way eq "rrip"} {
      # Both RRIP macros sit in one row of the middle pair, back to back
      set x [expr {$origin_x + $pair * $pair_pitch + $row * $back_pitch}]
      set y [expr {$origin_y + $first_row * $row_pitch + $row_pitch / 2}]
      set y [snap $y $grid]
      set flipped 0
      set pins_right $row
    } else {
      set flipped [expr {$stack_row % 2}]
      set pins_right $right
    }
    if {$pins_right} {
      set orientation [expr {$flipped ? "R180" : "MY"}]
    } else {
      set orientation [expr {$flipped ? "MX" : "R0"}]
    }
    place_macro -macro_name [dict get $rams $way $row] -location [list $x $y] \
      -orientation $orientation
  }
}
