# Port budgets of the layout blocks of a parent, measured with OpenSTA on the
# parent's hierarchical netlist and written as a table that
# syn/constraint.sdc reads (Synthesis and layout, "Constraints").
set parent $::env(KN_PARENT)
set period 2350.0

foreach lib $::env(KN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(KN_NETLIST)
link_design $parent
set ::env(DESIGN_NAME) $parent
read_sdc $::env(KN_SDC)
set sta_recovery_removal_checks_enabled 0

# Registers of the parent's own logic, which lies in its top module
set parent_q {}
set parent_d {}
foreach pin [all_registers -output_pins] {
  set name [get_full_name $pin]
  if {[string first / $name] == [string last / $name]} {
    dict set parent_q $name 1
  }
}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {[string first / $name] == [string last / $name]} {
    dict set parent_d $name 1
  }
}

# Instances of the blocks, found by the module they were synthesized from
set instances {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  regsub {\$.*} [get_property $cell ref_name] {} module
  if {$module in $::env(KN_BLOCKS)} {
    lappend instances $cell $module
  }
}
if {[llength $instances] == 0} {
  puts stderr "error: no block instance in $parent"
  exit 1
}

proc leaf_pins {net direction} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq $direction} {
      lappend pins $pin
    }
  }
  return $pins
}

proc other_pins {net direction} {
  set pins {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin is_hierarchical] && [get_property $pin direction] eq $direction} {
      lappend pins $pin
    }
  }
  return $pins
}

# Walk the parent's top module from a block port net, against the signal
# (upstream, from an input) or with it (downstream, from an output). The port
# qualifies when every path ends at one of the parent's register pins in
# ends, with no port, block or kept submodule on the way. The walk gives up
# past a limit of nets.
proc reaches_only_registers {net upstream ends} {
  if {$upstream} {
    set near output
    set far input
  } else {
    set near input
    set far output
  }
  set frontier [list $net]
  set seen {}
  while {[llength $frontier] > 0} {
    set net [lindex $frontier 0]
    set frontier [lrange $frontier 1 end]
    set name [get_full_name $net]
    if {[dict exists $seen $name]} {
      continue
    }
    dict set seen $name 1
    if {[dict size $seen] > 400} {
      return 0
    }
    if {[llength [get_ports -quiet -of_objects $net]] > 0 || [llength [other_pins $net $near]] > 0} {
      return 0
    }
    foreach pin [leaf_pins $net $near] {
      if {[dict exists $ends [get_full_name $pin]]} {
        continue
      }
      foreach next [get_pins -of_objects [get_cells -of_objects $pin]] {
        if {[get_property $next direction] eq $far} {
          lappend frontier [get_nets -of_objects $next]
        }
      }
    }
  }
  return 1
}

# A block input is driven from the parent's registers when its fan-in reaches
# only their outputs, and a block output feeds them when its fan-out ends only
# at their data pins
proc from_registers {net} {
  global parent_q
  return [reaches_only_registers $net 1 $parent_q]
}

proc to_registers {net} {
  global parent_d
  return [reaches_only_registers $net 0 $parent_d]
}

proc max_arrival {pin} {
  return [expr {max([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}]
}

set ports {}

# Per port of each block, over every bit and every instance: an input keeps
# the latest arrival, an output the earliest required time of its loads
foreach {cell module} $instances {
  set prefix "[get_full_name $cell]/"
  foreach pin [get_pins -of_objects $cell] {
    set direction [get_property $pin direction]
    regsub {\[[0-9]+\]$} [string range [get_full_name $pin] [string length $prefix] end] {} port
    set key "$module $port"
    if {$port eq "clk_i" || $port eq "rst_ni"} {
      continue
    }
    if {![dict exists $ports $key]} {
      dict set ports $key [list $direction 1 0.0 $period]
    }
    lassign [dict get $ports $key] direction ok arrival required
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq {}} {
      continue
    }
    if {$direction eq "input"} {
      set drivers [leaf_pins $net output]
      if {!$ok || [llength $drivers] != 1 || ![from_registers $net]} {
        set ok 0
      } else {
        set arrival [expr {max($arrival, [max_arrival [lindex $drivers 0]])}]
      }
    } else {
      set loads [leaf_pins $net input]
      if {!$ok || [llength $loads] == 0 || ![to_registers $net]} {
        set ok 0
      } else {
        foreach load $loads {
          foreach edge {rise fall} {
            set slack [get_property $load slack_max_$edge]
            if {$slack ne "INF"} {
              set required [expr {min($required, $slack + [get_property $load arrival_max_$edge])}]
            }
          }
        }
      }
    }
    dict set ports $key [list $direction $ok $arrival $required]
  }
}

set table [open $::env(KN_OUTPUT) w]
puts $table "# Generated by syn/port_budgets.tcl from the netlist of $::env(KN_SOURCE)."
puts $table "# Do not edit. Block, port, direction and the measured time in ps: the"
puts $table "# latest arrival at an input that the parent drives from its registers, and"
puts $table "# the delay behind an output that feeds the parent's registers (the period"
puts $table "# less the earliest required time), both at the slow corner without wires."
puts $table "set port_budget_$parent {"
set measured 0
foreach key [lsort [dict keys $ports]] {
  lassign [dict get $ports $key] direction ok arrival required
  if {!$ok || ($direction eq "output" && $required >= $period)} {
    continue
  }
  set value [expr {$direction eq "input" ? $arrival : $period - $required}]
  puts $table [format "  %s %s %.1f" $key $direction $value]
  incr measured
}
puts $table "}"
close $table
puts "$parent: [dict size $ports] block ports, $measured measured"
