`verilator_config
// The reset appears in assertion disable iff clauses as well as in the flops
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
// Package constants serve several builds, and each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
