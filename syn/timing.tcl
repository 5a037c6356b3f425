# Size and the three worst slow-corner setup paths of a synthesized netlist
# or, with KN_TIMING_STAGE=final, the sign-off checks of a routed unit.
source $::env(SCRIPTS_DIR)/load.tcl

if {[env_var_equals KN_TIMING_STAGE final]} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set report [open $::env(KN_REPORT) w]
  set failed 0

  # Every signal net with two or more pins has wires
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[$net getITermCount] + [$net getBTermCount] >= 2 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $report "unrouted nets $unrouted"

  # Router DRC violations
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set violations [expr {[file exists $drc_file] ? [llength [regexp -all -inline -line \
    {^\s*violation type} [read [open $drc_file]]]] : -1}]
  puts $report "drc violations $violations"
  if {$unrouted != 0 || $violations != 0} {
    set failed 1
  }

  # Setup and hold (recovery and removal included) at both corners
  foreach corner {WC BC} {
    foreach check {max min} {
      set path_ends [find_timing_paths -path_delay $check -corner $corner -sort_by_slack]
      if {[llength $path_ends] == 0} {
        puts $report "slack $corner $check none: no constrained path"
        set failed 1
        continue
      }
      set slack [get_property [lindex $path_ends 0] slack]
      puts $report [format "slack %s %s %.1f ps" $corner $check $slack]
      if {$slack < 0} {
        set failed 1
      }
    }
  }
  puts $report [expr {$failed ? "signoff FAIL" : "signoff PASS"}]
  close $report
  report_checks -path_delay max -corner WC -fields {fanout} >> $::env(KN_REPORT)
  report_checks -path_delay min -corner BC -fields {fanout} >> $::env(KN_REPORT)
  exit $failed
}

load_design 1_2_yosys.v 1_synth.sdc

# Reset pins are left out because the reset net is not buffered before
# placement, so its delay here means nothing. Layout times it.
set sta_recovery_removal_checks_enabled 0

set report [open $::env(KN_REPORT) w]

# Cells and area
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report [format "cells %d (%d macros)" $cells $macros]
puts $report [format "area %.1f um2" $area]

# Worst slack, then the worst path of each of the three worst signals (bus
# bits of one endpoint and start point count as one signal)
proc signal_name {pin} {
  regsub -all {\[[0-9]+\]|_reg(_[0-9]+)*\b|/[A-Z]+$} [get_full_name $pin] {} name
  return $name
}

set path_ends [find_timing_paths -path_delay max -corner WC -sort_by_slack \
  -group_path_count 1000 -endpoint_path_count 1]
if {[llength $path_ends] == 0} {
  puts $report "wns none: no constrained path"
  close $report
  exit 1
}
puts $report [format "wns %.1f ps (WC, setup)" [get_property [lindex $path_ends 0] slack]]
set signals {}
foreach path_end $path_ends {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set signal "[signal_name $start] [signal_name $end]"
  if {[lsearch -exact $signals $signal] >= 0} {
    continue
  }
  lappend signals $signal
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] == "output"} {
      incr depth
    }
  }
  # The launching flop is not logic
  if {![$start is_top_level_port]} {
    incr depth -1
  }
  puts $report [format "path slack %.1f ps, depth %d, from %s to %s" \
    [get_property $path_end slack] $depth [get_full_name $start] [get_full_name $end]]
  if {[llength $signals] == 3} {
    break
  }
}

# Worst flop-to-flop path, which the port budget does not affect
set internal [find_timing_paths -path_delay max -corner WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {[llength $internal] > 0} {
  set path_end [lindex $internal 0]
  set depth -1
  foreach point [get_property $path_end points] {
    if {[get_property [get_property $point pin] direction] == "output"} {
      incr depth
    }
  }
  puts $report [format "internal slack %.1f ps, depth %d, from %s to %s" \
    [get_property $path_end slack] $depth \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Units of a hierarchical build. Cells and area are counted in the instance
# named by the prefix. The worst slack is over every instance of the unit
# (indices ignored), from the worst endpoints of the whole design; a unit with
# none of them reports the bound.
if {[env_var_exists_and_non_empty KN_UNIT_PREFIXES]} {
  set unit_names {}
  foreach {name prefix} $::env(KN_UNIT_PREFIXES) {
    lappend unit_names $name
    set unit_prefix($name) $prefix
    set unit_cells($name) 0
    set unit_macros($name) 0
    set unit_area($name) 0.0
    set unit_wns($name) ""
    regsub -all {\[[0-9]+\]} $prefix {[]} unit_any($name)
  }
  foreach inst [$block getInsts] {
    regsub -all {\\} [$inst getName] {} inst_name
    set master [$inst getMaster]
    foreach name $unit_names {
      if {[string first $unit_prefix($name) $inst_name] == 0} {
        incr unit_cells($name)
        if {[$master isBlock]} {
          incr unit_macros($name)
        }
        set unit_area($name) [expr {$unit_area($name) \
          + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
      }
    }
  }
  set endpoint_count 20000
  set worst_ends [find_timing_paths -path_delay max -corner WC -sort_by_slack \
    -group_path_count $endpoint_count -endpoint_path_count 1]
  set bound [get_property [lindex $worst_ends end] slack]
  foreach path_end $worst_ends {
    regsub -all {\\} [get_full_name [get_property $path_end endpoint]] {} end_name
    regsub -all {\[[0-9]+\]} $end_name {[]} end_name
    foreach name $unit_names {
      if {$unit_wns($name) eq "" && [string first $unit_any($name) $end_name] == 0} {
        set unit_wns($name) [get_property $path_end slack]
      }
    }
  }
  foreach name $unit_names {
    if {$unit_wns($name) eq ""} {
      set wns_text [format "above %.1f ps" $bound]
    } else {
      set wns_text [format "%.1f ps" $unit_wns($name)]
    }
    puts $report [format "unit %s cells %d (%d macros) area %.1f um2 wns %s" $name \
      $unit_cells($name) $unit_macros($name) $unit_area($name) $wns_text]
  }
}
close $report

report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} >> $::env(KN_REPORT)
