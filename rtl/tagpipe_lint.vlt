`verilator_config
// The shared package holds constants for every unit; the tag pipeline uses a few
lint_off -rule UNUSEDPARAM -file "*kn_pkg.sv"
