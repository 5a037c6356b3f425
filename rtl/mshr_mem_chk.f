// Bound checkers of kn_mshr and kn_mem
rtl/checkers/kn_mshr_chk.sv
rtl/checkers/kn_mem_chk.sv
rtl/checkers/kn_mem_trk_chk.sv
rtl/checkers/kn_mshr_mem_binds.sv
