// Bound checkers of the register block
rtl/checkers/kn_csr_chk.sv
rtl/checkers/kn_csr_regs_chk.sv
rtl/checkers/kn_csr_binds.sv
