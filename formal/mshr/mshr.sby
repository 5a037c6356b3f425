# kn_mshr with kn_mem at 4 MSHRs, 4 lines, 2 write-back and 4 tracking entries.
# line: one MSHR per line, unbounded (abc pdr).
# order: no read passes a tracked write to its line and no write passes an
# older write or an outstanding read of its line, unbounded (2-induction).
# retire: retirement within RETIRE_BOUND (153) cycles of the fill handshake,
# unbounded (14-induction; the base case runs on bitwuzla, which is faster
# there, and the induction step on yices).
# cover: the environment reaches a parked read, a forward, a chained write,
# a failed fill, a list of two, two closed lists and the last entry retiring.
[tasks]
line proof
order proof
retire proof
cover

[options]
proof: mode prove
cover: mode cover
order: depth 2
retire: depth 14
cover: depth 24

[engines]
line: abc pdr
order: smtbmc yices
retire: smtbmc --basecase bitwuzla
retire: smtbmc --induction yices
cover: smtbmc yices

[script]
line: read_slang -D KN_LINE kn_pkg.sv kn_fifo.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_mshr_pkg.sv kn_mshr_cam.sv kn_mshr_issue.sv kn_mshr_list.sv kn_mshr.sv kn_mem_stat.sv kn_mem_wb.sv kn_mem_trk.sv kn_mem.sv kn_mshr_formal.sv --top kn_mshr_formal
order: read_slang -D KN_ORDER -D KN_INVARIANTS kn_pkg.sv kn_fifo.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_mshr_pkg.sv kn_mshr_cam.sv kn_mshr_issue.sv kn_mshr_list.sv kn_mshr.sv kn_mem_stat.sv kn_mem_wb.sv kn_mem_trk.sv kn_mem.sv kn_mshr_formal.sv --top kn_mshr_formal
retire: read_slang -D KN_RETIRE -D KN_INVARIANTS kn_pkg.sv kn_fifo.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_mshr_pkg.sv kn_mshr_cam.sv kn_mshr_issue.sv kn_mshr_list.sv kn_mshr.sv kn_mem_stat.sv kn_mem_wb.sv kn_mem_trk.sv kn_mem.sv kn_mshr_formal.sv --top kn_mshr_formal
cover: read_slang -D KN_COVER kn_pkg.sv kn_fifo.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_mshr_pkg.sv kn_mshr_cam.sv kn_mshr_issue.sv kn_mshr_list.sv kn_mshr.sv kn_mem_stat.sv kn_mem_wb.sv kn_mem_trk.sv kn_mem.sv kn_mshr_formal.sv --top kn_mshr_formal
prep -top kn_mshr_formal
memory_map
opt_clean

[files]
../../rtl/common/kn_pkg.sv
../../rtl/common/kn_fifo.sv
../../rtl/common/kn_rr_arb.sv
../../rtl/common/kn_ram_1r1w.sv
../../rtl/slice/kn_mshr_pkg.sv
../../rtl/slice/kn_mshr_cam.sv
../../rtl/slice/kn_mshr_issue.sv
../../rtl/slice/kn_mshr_list.sv
../../rtl/slice/kn_mshr.sv
../../rtl/slice/kn_mem_stat.sv
../../rtl/slice/kn_mem_wb.sv
../../rtl/slice/kn_mem_trk.sv
../../rtl/slice/kn_mem.sv
kn_mshr_formal.sv
