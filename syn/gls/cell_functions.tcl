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

# Only the cells are flattened. Set and reset pins tied inactive are dropped
# from the flops, so the flops of one reset net share one trigger in Verilator.
flatten
opt_expr
opt_dff -nodffe -nosdff
opt_clean -purge

tee -o $::env(KN_GLS_STAT) stat
write_verilog -noattr $::env(KN_GLS_OUTPUT)
