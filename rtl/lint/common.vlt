`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/common/*" -match "*rst_ni*"

// The poison pattern is used by the units that store uncorrectable words, not
// by the code cells themselves.
lint_off -rule UNUSEDPARAM -file "*rtl/common/au_secded_pkg.sv" -match "*AU_SECDED_POISON*"

// The macro tables are read only by the RAM wrappers when they are
// synthesized for ASAP7, which lint does not elaborate, and a macro shape is
// passed whole although only its width is needed
lint_off -rule UNUSEDPARAM -file "*rtl/common/au_ram_macro_pkg.sv" -match "*FlopMaxBits*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/au_ram_macro_pkg.sv" -match "*shape*"
