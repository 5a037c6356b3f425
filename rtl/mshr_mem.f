// kn_mshr and kn_mem with the shared primitives they use
rtl/common/kn_pkg.sv
rtl/common/kn_fifo.sv
rtl/common/kn_rr_arb.sv
rtl/common/kn_ram_1r1w.sv
rtl/slice/kn_mshr_pkg.sv
rtl/slice/kn_mshr.sv
rtl/slice/kn_mem_stat.sv
rtl/slice/kn_mem_wr.sv
rtl/slice/kn_mem.sv
