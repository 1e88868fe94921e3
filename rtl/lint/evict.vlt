`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/evict/*" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/host/*" -match "*rst_ni*"
