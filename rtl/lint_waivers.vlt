`verilator_config

// The primitives have no common top, so their unit build lints every module
// that nothing instantiates; a shipped build always names its top.
lint_off -rule MULTITOP

// The shared package holds the constants of every unit, and a unit build uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kn_pkg.sv"

// The error record travels whole, and the error log reads only the fields
// of its own record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/kn_csr_err_log.sv" -match "*event_sel*"
