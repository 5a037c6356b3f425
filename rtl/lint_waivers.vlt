`verilator_config

// The primitives have no common top, so their unit build lints every module
// that nothing instantiates; a shipped build always names its top.
lint_off -rule MULTITOP

// Bound checkers sample rst_ni with $rose and in disable iff, a synchronous use of the
// asynchronous reset that never reaches the design.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"

// The shared package holds the constants of every unit, and a unit build uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kn_pkg.sv"
