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

# Instances of the blocks, found by the module they were synthesized from.
# Every block must be a module of its own in the netlist, or its logic would
# count as the parent's.
set instances {}
set block_of {}
set found {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  regsub {\$.*} [get_property $cell ref_name] {} module
  if {$module in $::env(KN_BLOCKS)} {
    lappend instances $cell $module
    dict set block_of [get_full_name $cell] $module
    dict set found $module 1
  }
}
foreach module $::env(KN_BLOCKS) {
  if {![dict exists $found $module]} {
    puts stderr "error: $module has no instance of its own in the netlist of $parent"
    exit 1
  }
}

# Register pins anywhere in the parent, its blocks included. RAM macros count
# as registers.
set register_cell {}
set register_q {}
set register_d {}
foreach cell [all_registers -cells] {
  dict set register_cell [get_full_name $cell] 1
}
foreach pin [all_registers -output_pins] {
  dict set register_q [get_full_name $pin] 1
}
foreach pin [all_registers -data_pins] {
  dict set register_d [get_full_name $pin] 1
}

# Block instance that holds a leaf pin, or {} for the parent's own logic,
# which includes the parent's kept submodules
proc owner {name} {
  global block_of
  set top [lindex [split $name /] 0]
  if {[string first / $name] != [string last / $name] && [dict exists $block_of $top]} {
    return $top
  }
  return {}
}

# Leaf pins and parent ports on the net of a pin, across the hierarchy
proc connected {pin direction} {
  set pins {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[get_property $other is_port]} {
      # A parent input drives the net and a parent output is a load of it
      if {[get_property $other direction] ne $direction} {
        lappend pins $other
      }
    } elseif {![get_property $other is_hierarchical] && [get_property $other direction] eq $direction} {
      lappend pins $other
    }
  }
  $iterator finish
  return $pins
}

proc cell_pins {cell direction} {
  set pins {}
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] eq $direction} {
      lappend pins $pin
    }
  }
  return $pins
}

# Walk from a pin of block instance $block against the signal (upstream, from
# an input) or with it (downstream, from an output) and return whether every
# path ends at a register of the parent, or at a register of another block
# that sits at that block's port with at most buffers and inverters between,
# and which blocks those were. Any other end (a port of the parent, logic of
# another block, a way back into the same block, the reset or clock pin of a
# register) disqualifies the port and is given as the reason.
proc walk {pin block upstream} {
  global walked register_cell block_of
  if {$upstream} {
    upvar #0 register_q ends
  } else {
    upvar #0 register_d ends
  }
  set name [get_full_name $pin]
  set key "$block $upstream $name"
  if {[dict exists $walked $key]} {
    return [dict get $walked $key]
  }
  if {[get_property $pin is_port]} {
    set result [list 0 {} "a port of the parent ($name)"]
    dict set walked $key $result
    return $result
  }
  set holder [owner $name]
  set cell [get_cells -of_objects $pin]
  if {$holder eq $block} {
    set result [list 0 {} "a way back into the block ($name)"]
  } elseif {[dict exists $ends $name]} {
    set result [list 1 [expr {$holder eq {} ? "parent" : [dict get $block_of $holder]}] {}]
  } elseif {[dict exists $register_cell [get_full_name $cell]]} {
    set result [list 0 {} "a register pin that is not data ($name)"]
  } elseif {$holder ne {} && !([get_property $cell is_buffer] || [get_property $cell is_inverter])} {
    set result [list 0 {} "logic of [dict get $block_of $holder] ($name)"]
  } else {
    set result [list 1 {} {}]
    set sources {}
    foreach next [cell_pins $cell [expr {$upstream ? "input" : "output"}]] {
      foreach far [connected $next [expr {$upstream ? "output" : "input"}]] {
        if {$holder ne {} && ([get_property $far is_port] || [owner [get_full_name $far]] ne $holder)} {
          set result [list 0 {} "a path through [dict get $block_of $holder] ($name)"]
          break
        }
        lassign [walk $far $block $upstream] ok reached reason
        if {!$ok} {
          set result [list 0 {} $reason]
          break
        }
        set sources [lsort -unique [concat $sources $reached]]
      }
      if {![lindex $result 0]} {
        break
      }
    }
    if {[lindex $result 0]} {
      set result [list 1 $sources {}]
    }
  }
  dict set walked $key $result
  return $result
}
set walked {}

proc max_arrival {pin} {
  return [expr {max([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}]
}

set ports {}

# Per port of each block, over every bit and every instance: an input keeps
# the latest arrival, an output the earliest required time of its loads
# outside the block
foreach {cell module} $instances {
  set instance [get_full_name $cell]
  set prefix "$instance/"
  foreach pin [get_pins -of_objects $cell] {
    set direction [get_property $pin direction]
    regsub {\[[0-9]+\]$} [string range [get_full_name $pin] [string length $prefix] end] {} port
    set key "$module $port"
    if {$port eq "clk_i" || $port eq "rst_ni"} {
      continue
    }
    if {![dict exists $ports $key]} {
      dict set ports $key [list $direction 1 0.0 $period {} {}]
    }
    lassign [dict get $ports $key] direction ok arrival required sources reason
    if {$direction eq "input"} {
      set drivers [connected $pin output]
      if {[llength $drivers] == 0} {
        continue
      }
      if {[llength $drivers] != 1} {
        puts stderr "error: [llength $drivers] drivers of [get_full_name $pin]"
        exit 1
      }
      set driver [lindex $drivers 0]
      if {![get_property $driver is_port]} {
        set arrival [expr {max($arrival, [max_arrival $driver])}]
      }
      lassign [walk $driver $instance 1] bit_ok reached bit_reason
    } else {
      set loads {}
      foreach load [connected $pin input] {
        if {[get_property $load is_port] || [owner [get_full_name $load]] ne $instance} {
          lappend loads $load
        }
      }
      if {[llength $loads] == 0} {
        if {$ok} {
          set ok 0
          set reason "no load outside the block on [get_full_name $pin]"
        }
        dict set ports $key [list $direction $ok $arrival $required $sources $reason]
        continue
      }
      set bit_ok 1
      set reached {}
      set bit_reason {}
      foreach load $loads {
        if {![get_property $load is_port]} {
          foreach edge {rise fall} {
            set slack [get_property $load slack_max_$edge]
            if {$slack ne "INF"} {
              set required [expr {min($required, $slack + [get_property $load arrival_max_$edge])}]
            }
          }
        }
      }
      foreach load $loads {
        lassign [walk $load $instance 0] load_ok load_reached load_reason
        if {!$load_ok} {
          set bit_ok 0
          set bit_reason $load_reason
          break
        }
        set reached [concat $reached $load_reached]
      }
    }
    if {$ok && !$bit_ok} {
      set ok 0
      set reason $bit_reason
    }
    set sources [lsort -unique [concat $sources $reached]]
    dict set ports $key [list $direction $ok $arrival $required $sources $reason]
  }
}

set table [open $::env(KN_OUTPUT) w]
puts $table "# Generated by syn/port_budgets.tcl from the netlist of $::env(KN_SOURCE)."
puts $table "# Do not edit. Block, port, direction, the measured time in ps and the"
puts $table "# registers that the parent's logic connects the port to (parent, or a block"
puts $table "# whose register sits at its port). The time is the latest arrival at an"
puts $table "# input and the delay behind an output (the period less the earliest required"
puts $table "# time), both at the slow corner without wires between the blocks."
puts $table "set port_budget_$parent {"
set measured 0
foreach key [lsort [dict keys $ports]] {
  lassign [dict get $ports $key] direction ok arrival required sources reason
  set value [expr {$direction eq "input" ? $arrival : $period - $required}]
  if {$ok && $direction eq "output" && $required >= $period} {
    set ok 0
    set reason "no timed load"
  }
  if {$ok && [llength $sources] == 0} {
    set ok 0
    set reason "driven by constants only"
  }
  if {!$ok} {
    puts [format "not measured: %s %s %s (%.1f): %s" {*}$key $direction $value $reason]
    continue
  }
  puts $table [format "  %s %s %.1f %s" $key $direction $value [join $sources ,]]
  incr measured
}
puts $table "}"
close $table
puts "$parent: [dict size $ports] block ports, $measured measured"
