# Timing constraints of every Knighton-LLC build, in ASAP7 units (ps).

set clk_period 2350
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port budget
#
# Most signals between units leave or land at a flop on at least one side, so
# the far side is given 30% of the period (max) and a feedthrough keeps 40%.
# Paths that cross units are timed whole in the kn_top synthesis. The minimum
# is the fast-corner clock-to-output of an ASAP7 flop (about 32 ps), and
# outputs promise the same to their receivers, so the hold checks of the two
# sides of a boundary agree.
set port_max [expr {0.3 * $clk_period}]
set port_min 30

# At the top level rst_ni is the raw asynchronous reset and reaches only the
# reset synchronizer, whose flops are cleared asynchronously and release the
# reset two cycles later, so the port itself is not timed. In a unit build
# rst_ni stands for that synchronizer's output and is timed like any input,
# which checks recovery and removal at every reset pin.
set top_reset [expr {$::env(DESIGN_NAME) eq "kn_top"}]
if {$top_reset} {
  set_false_path -from [get_ports rst_ni]
}
set timed_inputs {}
foreach port [all_inputs -no_clocks] {
  if {!$top_reset || [get_property $port name] ne "rst_ni"} {
    lappend timed_inputs $port
  }
}

# The units on the far side of a port hang off the same balanced clock tree,
# so after clock tree synthesis the port delays are taken from the clock as it
# arrives at one of this unit's registers rather than from the ideal edge. A
# unit build would otherwise see its whole insertion delay (about 300 ps on a
# 40,000-cell unit) as hold time lost at every input and setup time lost at
# every output. Before the tree exists the reference pin adds nothing.
set io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set io_args [list -clock clk_i]
if {!$top_reset && $io_reference ne {}} {
  lappend io_args -reference_pin $io_reference
}

set_input_delay {*}$io_args -max $port_max $timed_inputs
set_input_delay {*}$io_args -min $port_min $timed_inputs
set_output_delay {*}$io_args -max $port_max [all_outputs]
set_output_delay {*}$io_args -min [expr {-$port_min}] [all_outputs]

# Budgets measured in the parent
#
# A block port that its parent connects only to registers gets the time
# measured in the parent instead of 30%: an input the latest arrival at the
# block and an output the delay behind it. The path may run through the
# parent's own logic, and a register at the far end may also be one of
# another block that sits right at that block's port, since no build of that
# block can make the time longer. make port-budgets measures them in the
# parent's layout-size synthesis and writes syn/budgets/<parent>.tcl. The
# synthesis has no wires between the blocks, so every budget keeps 10% of the
# period on top. The minimum delays stay as above.
#
# A port whose path in the parent runs through logic of another block keeps
# the common budget, because that block's own build does not hold its logic
# to the time it has in the parent. issue_rec_o of kn_data_issue (through the
# command select of kn_data_port) and slot_wb_i of kn_data_read (through an
# AND in kn_fill_merge) are such ports, and both blocks meet the clock with
# the common budget on them.
set wire_allowance [expr {0.1 * $clk_period}]
set budget_dir [file join [file dirname [expr {[info exists ::env(SDC_FILE)] ? \
  $::env(SDC_FILE) : $::env(KN_SDC)}]] budgets]
foreach table [lsort [glob -nocomplain -directory $budget_dir *.tcl]] {
  source $table
}
foreach table [info vars port_budget_*] {
  foreach {block port direction measured registers} [set $table] {
    if {$block ne $::env(DESIGN_NAME)} {
      continue
    }
    set budget [expr {$measured + $wire_allowance}]
    if {$direction eq "input"} {
      set_input_delay {*}$io_args -max $budget [get_ports $port]
    } else {
      set_output_delay {*}$io_args -max $budget [get_ports $port]
    }
  }
}
