`verilator_config

// The snoop decision reads the kind, line and tracker of the operation, and
// the hit, GO, way and id fields of the lookups; the other fields serve the
// accelerator flows
lint_off -rule UNUSEDSIGNAL -file "*rtl/snoop/au_snoop_decide.sv" -match "*'op_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snoop/au_snoop_decide.sv" -match "*'mshr_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snoop/au_snoop_decide.sv" -match "*'evict_i'*"

// The stage line's fill level is not needed
lint_off -rule PINCONNECTEMPTY -file "*rtl/snoop/au_snoop.sv" -match "*count_o*"
