// ============================================================================
// rtl/lint/verilator.vlt: lint waivers for the RTL
// ============================================================================

`verilator_config

// Concurrent assertions name the asynchronous reset in disable iff, which the
// linter counts as a synchronous use of the same net. No flop samples it.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*'"

// The last synchronizer stage is shifted by the clock and drives the
// asynchronous reset of the logic behind it, as intended.
lint_off -rule SYNCASYNCNET -file "*/sal_reset_sync.sv" -match "*.stage'"
