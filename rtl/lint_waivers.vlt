`verilator_config

// The primitives have no common top, so their unit build lints every module
// that nothing instantiates; a shipped build always names its top.
lint_off -rule MULTITOP

// Bound checkers sample rst_ni with $rose and in disable iff, a synchronous use of the
// asynchronous reset that never reaches the design.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"

// The reset synchronizer is the one place where the asynchronous reset meets
// flops that also release it synchronously, which is its purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/common/kn_reset_sync.sv"

// The shared package holds the constants of every unit, and a unit build uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kn_pkg.sv"

// Bound checkers take whole records and check a few fields of each, and
// their shadow models (simulation only, never synthesized) use blocking
// assignments for their scoreboards.
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/*"
lint_off -rule BLKSEQ -file "*rtl/checkers/*"

// The error record travels whole, and the error log reads only the fields
// of its own record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/kn_csr_err_log.sv" -match "*event_sel*"
