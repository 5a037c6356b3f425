# Per-ID order of the read reorder buffer, two IDs. prove: unbounded at two
# slots (single-line bursts of 1 to 4 beats). bmc: four slots, bursts of up
# to two line requests, bounded at 10 cycles from reset.
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang -G DEPTH=2 -G MAX_LINES=1 --top kn_rob_formal kn_pkg.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_rob.sv kn_rob_formal.sv
bmc: read_slang -G DEPTH=4 -G MAX_LINES=2 --top kn_rob_formal kn_pkg.sv kn_rr_arb.sv kn_ram_1r1w.sv kn_rob.sv kn_rob_formal.sv
prep -top kn_rob_formal

[files]
../../rtl/common/kn_pkg.sv
../../rtl/common/kn_rr_arb.sv
../../rtl/common/kn_ram_1r1w.sv
../../rtl/dist/kn_rob.sv
kn_rob_formal.sv
