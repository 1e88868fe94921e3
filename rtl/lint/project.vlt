`verilator_config
// The reset appears in assertion disable iff clauses as well as in the flops
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
// Package constants serve several builds, and each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// An allocation without a claim reads only the plain answers of the eviction buffer
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/au_pkg.sv" -match "*function variable*'ready'*"
