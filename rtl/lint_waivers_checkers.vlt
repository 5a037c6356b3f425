`verilator_config

// Read only by the lint runs that include the bound checkers. A shipped
// build with checkers is linted once more without them and without this file
// (lint-design-<build> in the Makefile), so the design's own use of the reset
// is still checked.

// Bound checkers sample the reset with $rose and in disable iff, a synchronous
// use that never reaches the design. Verilator reports it at the declaration
// of the design's reset net (rst_ni of the unit, or the last stage of
// kn_reset_sync in kn_top), so it cannot be waived by checker file.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/kn_reset_sync.sv" -match "*rst_q'*"

// Bound checkers take whole records and check a few fields of each, and
// their shadow models (simulation only, never synthesized) use blocking
// assignments for their scoreboards.
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/*"
lint_off -rule BLKSEQ -file "*rtl/checkers/*"
