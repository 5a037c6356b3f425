# Replace every standard cell of a netlist by its Liberty function for the
# gate-level Verilator build (make gls-top)
#
# The netlist's own modules keep their hierarchy, so a module that is
# instantiated twice is still built once. The macros stay instances and are
# resolved by their simulation models.
yosys -import

foreach lib $::env(KN_GLS_LIBERTY) {
  read_liberty -ignore_miss_func $lib
}
setattr -mod -set kn_cell 1 *
foreach lib $::env(KN_GLS_MACRO_LIBS) {
  read_liberty -lib $lib
}

read_verilog $::env(KN_GLS_NETLIST)
setattr -mod -set keep_hierarchy 1 A:kn_cell %n
hierarchy -check -top $::env(KN_GLS_TOP)

# Short module names. Synthesis names a module after its first instance path,
# which Verilator shortens to a hash once escaped, and then fails to find the
# module's file by that name.
set list_file $::env(KN_GLS_OUTPUT).objects
select -write $list_file A:kn_cell %n A:blackbox %d
set modules {}
foreach object [split [string trim [read [open $list_file]]] "\n"] {
  set module [string trimleft [lindex [split $object "/"] 0] "\\"]
  if {$module ne $::env(KN_GLS_TOP) && [string first "\$" $module] >= 0} {
    dict set modules $module 1
  }
}
set index 0
foreach module [dict keys $modules] {
  set short "[lindex [split $module "\$"] 0]_g$index"
  yosys rename $module $short
  chtype -map $module $short
  incr index
}

# Only the cells are flattened. Set and reset pins tied inactive are dropped
# from the flops, so the flops of one reset net share one trigger in Verilator.
flatten
opt_expr
opt_dff -nodffe -nosdff
opt_clean -purge

tee -o $::env(KN_GLS_STAT) stat
write_verilog -noattr $::env(KN_GLS_OUTPUT)
