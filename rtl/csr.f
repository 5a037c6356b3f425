// Register block
rtl/csr/kn_csr_pkg.sv
rtl/csr/kn_csr_err_log.sv
rtl/csr/kn_csr_apb.sv
rtl/csr/kn_csr_regs.sv
rtl/csr/kn_csr_part.sv
rtl/csr/kn_csr.sv
