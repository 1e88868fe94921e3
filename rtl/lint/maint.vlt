`verilator_config

// The walker reads the operation and outcome of a result, not its wait reason
lint_off -rule UNUSEDSIGNAL -file "*rtl/maint/au_walk.sv" -match "*'result_i'*"
