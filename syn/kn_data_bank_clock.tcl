# Clock arrival at the way RAM macros and the registers of kn_data_bank.
source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr {[env_var_equals KN_CLOCK_STAGE final] ? "final" : "cts"}]
if {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  load_design 4_cts.odb 4_cts.sdc
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement
}

set report [open $::env(KN_REPORT) w]
puts $report "stage $stage"

# Clock pins of the macros and of the flops
set macro_clocks {}
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[[[sta::sta_to_db_inst [$pin instance]] getMaster] isBlock]} {
    lappend macro_clocks $pin
  } else {
    lappend register_clocks $pin
  }
}
if {[llength $macro_clocks] == 0 || [llength $register_clocks] == 0} {
  puts $report "clock pins missing: [llength $macro_clocks] macros, [llength $register_clocks] registers"
  close $report
  exit 1
}

# Spread of the rising clock edge over each group. The late arrival is the
# worst over both corners (the slow one) and the early arrival the best (the
# fast one).
proc arrival_range {pins property} {
  set low {}
  set high {}
  foreach pin $pins {
    set arrival [get_property $pin $property]
    if {$low eq {} || $arrival < [lindex $low 0]} {
      set low [list $arrival [get_full_name $pin]]
    }
    if {$high eq {} || $arrival > [lindex $high 0]} {
      set high [list $arrival [get_full_name $pin]]
    }
  }
  return [list $low $high]
}

foreach {corner property} {WC arrival_max_rise BC arrival_min_rise} {
  foreach {name pins} [list macro $macro_clocks register $register_clocks] {
    lassign [arrival_range $pins $property] low high
    puts $report [format "latency %s %s %.1f to %.1f ps, %d pins, earliest %s, latest %s" \
      $corner $name [lindex $low 0] [lindex $high 0] [llength $pins] [lindex $low 1] \
      [lindex $high 1]]
  }
}

# Worst hold at the macro data pins and worst setup at the read row
set macro_inputs {}
foreach pin $macro_clocks {
  foreach input [get_pins -of_objects [$pin instance] -filter "direction == input"] {
    if {$input ne $pin} {
      lappend macro_inputs $input
    }
  }
}
foreach corner {WC BC} {
  set path_ends [find_timing_paths -path_delay min -corner $corner -to $macro_inputs]
  puts $report [format "hold %s macro inputs %.1f ps" $corner \
    [get_property [lindex $path_ends 0] slack]]
  set path_ends [find_timing_paths -path_delay max -corner $corner -to [get_ports rdata_o*]]
  puts $report [format "setup %s rdata_o %.1f ps" $corner \
    [get_property [lindex $path_ends 0] slack]]
}
close $report
