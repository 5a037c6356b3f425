# Per-ID order of the read reorder buffer, two IDs. prove: unbounded at two
# slots, single-line bursts of 1 to 4 beats (abc pdr). prove4: unbounded at
# four slots, bursts of one or two line requests, by 1-induction over the
# invariants of the harness (KN_INVARIANTS).
[tasks]
prove
prove4

[options]
mode prove
prove4: depth 1

[engines]
prove: abc pdr
prove4: smtbmc bitwuzla

[script]
prove: read_slang -G DEPTH=2 -G MAX_LINES=1 --top kn_rob_formal kn_pkg.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_rob.sv kn_rob_formal.sv
prove4: read_slang -D KN_INVARIANTS -G DEPTH=4 -G MAX_LINES=2 --top kn_rob_formal kn_pkg.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_rob.sv kn_rob_formal.sv
prep -top kn_rob_formal
prove4: memory_map
prove4: opt_clean

[files]
../../rtl/common/kn_pkg.sv
../../rtl/common/kn_rr_arb.sv
../../rtl/common/kn_ram_1r1w.sv
../../rtl/dist/kn_rob.sv
kn_rob_formal.sv
