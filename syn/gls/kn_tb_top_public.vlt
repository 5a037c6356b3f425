// Signals of the testbench that cocotb reaches. The netlist itself is built
// without public signals, which would keep every gate output as a variable.
`verilator_config
public_flat_rw -module "kn_tb_top" -var "*"
