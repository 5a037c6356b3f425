# One OpenSTA step of syn/hier_timing.py: a unit module on its own, or kn_top
# with slices replaced by timing models.
set step $::env(KN_HIER_STEP)
set report [open $::env(KN_REPORT) w]

proc fail {message} {
  global report
  puts $report "error $message"
  close $report
  puts stderr "error: $message"
  exit 1
}

foreach lib $::env(KN_LIB_FILES) {
  read_liberty $lib
}
if {[info exists ::env(KN_MODEL_LIBS)]} {
  foreach lib $::env(KN_MODEL_LIBS) {
    read_liberty $lib
  }
}
read_verilog $::env(KN_NETLIST)

# Module names from the instance-caching front end hold brackets, which the
# linker takes as escaped
set module $::env(KN_MODULE)
if {[catch {link_design [string map {[ \\[ ] \\]} $module]} message]} {
  fail "link of $module failed: $message"
}
if {[llength [get_cells *]] == 0} {
  fail "$module linked empty"
}

set ::env(DESIGN_NAME) $::env(KN_UNIT)
read_sdc $::env(KN_SDC)

# Reset pins are not timed before placement, as in syn/timing.tcl
set sta_recovery_removal_checks_enabled 0

# Cells and area
set cells 0
set macros 0
set area 0.0
set black_boxes 0
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set cell [get_property $inst liberty_cell]
  if {$cell eq {} || $cell eq "NULL"} {
    if {$step eq "top"} {
      incr black_boxes
      continue
    }
    fail "[get_full_name $inst] has no library cell"
  }
  incr cells
  if {[get_property $cell is_memory]} {
    incr macros
  }
  set area [expr {$area + [get_property $cell area]}]
}
puts $report [format "cells %d (%d macros), %d black boxes" $cells $macros $black_boxes]
puts $report [format "area %.1f um2" $area]

# Logic depth of a path: cells between the launching flop or input port and
# the capturing flop or output port
proc path_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] == "output"} {
      incr depth
    }
  }
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr depth -1
  }
  return $depth
}

# Nets between modules are not buffered by synthesis, which maps every module
# on its own, so a boundary net with hundreds of loads can sit behind a single
# small gate. Such a path is marked at its first pin over the libraries' slew
# limit, because floorplan repair buffers it and its slack here means little.
set slew_limit 320.0

proc overloaded_pin {path_end} {
  global slew_limit
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin slew_max] > $slew_limit} {
      return [get_full_name $pin]
    }
  }
  return {}
}

proc path_line {label path_end} {
  set line [format "%s slack %.1f ps, depth %d, from %s to %s" $label \
    [get_property $path_end slack] [path_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
  set pin [overloaded_pin $path_end]
  if {$pin ne {}} {
    append line ", over the slew limit at $pin"
  }
  return $line
}

# Worst slack among path_ends whose every pin is within the slew limit
proc within_limit {label path_ends} {
  global report
  foreach path_end $path_ends {
    if {[overloaded_pin $path_end] eq {}} {
      puts $report [format "%s %.1f ps" $label [get_property $path_end slack]]
      return
    }
  }
  puts $report "$label none among the paths searched"
}

# Bus bits of one endpoint and start point count as one signal
proc signal_name {pin} {
  regsub -all {\\?\[[0-9]+\\?\]|_reg(_[0-9]+)*\b|/[A-Z]+$|\$_[A-Z0-9_]+_} [get_full_name $pin] {} name
  return $name
}

# The worst path of each of the three worst signals among path_ends
proc worst_signals {label path_ends} {
  global report
  set signals {}
  foreach path_end $path_ends {
    set signal "[signal_name [get_property $path_end startpoint]] [signal_name [get_property $path_end endpoint]]"
    if {[lsearch -exact $signals $signal] >= 0} {
      continue
    }
    lappend signals $signal
    puts $report [path_line $label $path_end]
    if {[llength $signals] == 3} {
      break
    }
  }
}

set path_ends [find_timing_paths -path_delay max -sort_by_slack \
  -group_path_count 1000 -endpoint_path_count 1]
if {[llength $path_ends] == 0} {
  fail "no constrained path in $module"
}
puts $report [format "wns %.1f ps" [get_property [lindex $path_ends 0] slack]]
worst_signals path $path_ends
if {$step eq "unit"} {
  within_limit "limited wns" $path_ends
}
puts $report [format "overloaded %d pins over the slew limit, %d drivers over their maximum capacitance" \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count]]

if {$step eq "unit"} {
  # Worst flop-to-flop path, which the port budget does not affect
  set internal [find_timing_paths -path_delay max \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]]
  if {[llength $internal] > 0} {
    puts $report [path_line internal [lindex $internal 0]]
  } else {
    puts $report "internal none"
  }
  if {[info exists ::env(KN_MODEL)]} {
    write_timing_model -library_name $::env(KN_MODEL_CELL) \
      -cell_name $::env(KN_MODEL_CELL) $::env(KN_MODEL)
    puts $report "model $::env(KN_MODEL_CELL)"
  }
} else {
  # Paths with both ends in slice 0 when it is in gates, the other paths, and
  # the worst endpoint in each unit's first instance
  proc plain_name {name} {
    return [string map {\\ {} / .} $name]
  }
  set flat [plain_name $::env(KN_FLAT_PREFIX)]
  set slice_ends {}
  set other_ends {}
  set worst_ends [find_timing_paths -path_delay max -sort_by_slack \
    -group_path_count 20000 -endpoint_path_count 1]
  set bound [get_property [lindex $worst_ends end] slack]
  within_limit "limited wns" $worst_ends
  set regions {}
  foreach {name prefix} $::env(KN_REGIONS) {
    lappend regions $name "$prefix."
    set region_wns($name) {}
    set region_limited($name) {}
  }
  foreach path_end $worst_ends {
    set start [plain_name [get_full_name [get_property $path_end startpoint]]]
    set end [plain_name [get_full_name [get_property $path_end endpoint]]]
    if {$flat ne {} && [string first $flat $start] == 0 && [string first $flat $end] == 0} {
      lappend slice_ends $path_end
    } else {
      lappend other_ends $path_end
    }
    foreach {name prefix} $regions {
      if {$region_limited($name) eq {} && [string first $prefix $end] == 0} {
        if {$region_wns($name) eq {}} {
          set region_wns($name) [get_property $path_end slack]
        }
        if {[overloaded_pin $path_end] eq {}} {
          set region_limited($name) [get_property $path_end slack]
        }
      }
    }
  }
  if {$flat ne {}} {
    if {[llength $slice_ends] == 0} {
      fail "no path inside $flat among the worst 20,000 endpoints"
    }
    puts $report [format "inside wns %.1f ps" [get_property [lindex $slice_ends 0] slack]]
    worst_signals "inside path" $slice_ends
    within_limit "inside limited wns" $slice_ends
  }
  if {[llength $other_ends] > 0} {
    puts $report [format "outside wns %.1f ps" [get_property [lindex $other_ends 0] slack]]
    worst_signals "outside path" $other_ends
    within_limit "outside limited wns" $other_ends
  }
  foreach {name prefix} $regions {
    set line "region $name wns"
    foreach value [list $region_wns($name) $region_limited($name)] {
      if {$value eq {}} {
        append line [format " above %.1f ps" $bound]
      } else {
        append line [format " %.1f ps" $value]
      }
      append line ", limited"
    }
    puts $report [string range $line 0 end-9]
  }

  # Named paths between the units of slice 0, each through one or more groups
  # of unit pins
  set pin_prefix [string map {[ \\[ ] \\]} $::env(KN_FLAT_PREFIX)]
  foreach {name through} $::env(KN_NAMED_PATHS) {
    set pins {}
    foreach group [split $through ","] {
      set group_pins [get_pins -quiet $pin_prefix$group]
      if {[llength $group_pins] == 0} {
        fail "named path $name: no pin matches $::env(KN_FLAT_PREFIX)$group"
      }
      lappend pins -through $group_pins
    }
    set named [find_timing_paths -path_delay max {*}$pins]
    if {[llength $named] == 0} {
      fail "named path $name: no constrained path through [join [split $through ,] { and }]"
    }
    puts $report [path_line "named $name" [lindex $named 0]]
  }
}
close $report

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} >> $::env(KN_REPORT)
