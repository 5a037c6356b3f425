# kn_mshr with kn_mem at 4 MSHRs, 2 write-back and 4 tracking entries: one MSHR per
# line, no read or write passing an older access to its line, and retirement
# within FILL_BOUND cycles of the fill (unbounded proof with abc pdr)
[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 16

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL kn_pkg.sv kn_fifo.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_mshr_pkg.sv kn_mshr.sv kn_mem_stat.sv kn_mem_wr.sv kn_mem.sv kn_mshr_formal.sv --top kn_mshr_formal
prep -top kn_mshr_formal
memory_map
opt_clean

[files]
../../rtl/common/kn_pkg.sv
../../rtl/common/kn_fifo.sv
../../rtl/common/kn_rr_arb.sv
../../rtl/common/kn_ram_1r1w.sv
../../rtl/slice/kn_mshr_pkg.sv
../../rtl/slice/kn_mshr.sv
../../rtl/slice/kn_mem_stat.sv
../../rtl/slice/kn_mem_wr.sv
../../rtl/slice/kn_mem.sv
kn_mshr_formal.sv
