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
# A block input that its parent drives from the parent's own registers gets
# the arrival measured there instead of 30%, and an output that feeds the
# parent's registers gets the delay behind it. Both are measured in the
# parent's layout-size synthesis without wires (syn/budgets/<parent>.tcl,
# written by make port-budgets), so each keeps 10% of the period on top for
# the wires between the blocks. The minimum delays stay as above.
set wire_allowance [expr {0.1 * $clk_period}]
set budget_dir [file join [file dirname [expr {[info exists ::env(SDC_FILE)] ? \
  $::env(SDC_FILE) : $::env(KN_SDC)}]] budgets]
foreach table [lsort [glob -nocomplain -directory $budget_dir *.tcl]] {
  source $table
}
foreach table [info vars port_budget_*] {
  foreach {block port direction measured} [set $table] {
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

# Issue record of kn_data_issue. Beyond issue_rec_o, kn_data takes the row and
# way of a read through the command select of kn_data_port into the command
# registers of the four banks, where the way is decoded into way enables, and
# the rest of the record into the access stage register. In the synthesis of
# kn_data that logic takes at most 334 ps at the slow corner, setup included
# (way bits 334 ps, row bits 233 ps, the others 72 ps), so the issue record is
# given that rather than the 705 ps of the common budget. The figure has no
# wires between the blocks.
if {$::env(DESIGN_NAME) eq "kn_data_issue"} {
  set_output_delay {*}$io_args -max 334 [get_ports issue_rec_o*]
}

# Read stage of kn_data_read. Its row, record and write-data inputs come from
# registers of kn_data: the row from the row register of each bank through the
# 4-to-1 bank select, the rest from the read-stage registers, and the fill-queue
# flags from registers of kn_fill_merge. Behind the block the answers go into
# the response FIFOs of kn_data_rsp and the corrected line into the modify
# stage register, in the same cycle, and a register at either end would add a
# cycle to the read hit, which already takes the 14 cycles of the latency
# limit. In the synthesis of kn_data the row arrives by 411.4 ps at the slow
# corner and the other inputs by 235.7 ps (the read-stage valid, which is
# buffered for its fanout), so these inputs are given that rather than the
# 705 ps of the common budget. The figures have no wires between the blocks.
if {$::env(DESIGN_NAME) eq "kn_data_read"} {
  set_input_delay {*}$io_args -max 412 [get_ports row_i*]
  set_input_delay {*}$io_args -max 236 [get_ports {rd_valid_i rd_i* wdata_i* slot_wb_i* slot_head_i*}]
}

# Row locks of kn_data_issue. kn_data drives lock_set_i and lock_way_i
# straight from its access, row, read, modify and write stage registers, and
# lock_valid_i through the AND of each stage valid with its RMW flag. In the
# synthesis of kn_data they arrive by 117.6 ps and 243.4 ps at the slow corner,
# so they are given that rather than the 705 ps of the common budget.
if {$::env(DESIGN_NAME) eq "kn_data_issue"} {
  set_input_delay {*}$io_args -max 118 [get_ports {lock_set_i* lock_way_i*}]
  set_input_delay {*}$io_args -max 244 [get_ports lock_valid_i*]
}
