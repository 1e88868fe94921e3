`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/data/*" -match "*rst_ni*"

// The arbiters also give the grant as an index. The array selects its outputs
// with the one-hot grant and leaves the index unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/data/au_data_array.sv" -match "*_index'*"

// Linted alone, the array uses only part of the shared packages. The other
// constants serve the rest of the design.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
