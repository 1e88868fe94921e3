`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/evict/*" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/host/*" -match "*rst_ni*"

// The memory port offers a write response only to the client named in it, so
// the client field is not read again.
lint_off -rule UNUSEDSIGNAL -file "*rtl/evict/au_evict_memory.sv" -match "*mem_rsp_i*"
