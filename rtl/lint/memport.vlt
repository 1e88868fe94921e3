`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/memport/*" -match "*rst_ni*"

// The address queues are sized for one transfer a cycle, so no fill level is read
lint_off -rule PINCONNECTEMPTY -file "*rtl/memport/au_mem_master.sv" -match "*count_o*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/memport/au_mem_port.sv" -match "*busy_o*"

// The AR queue shares its entry type with AW, whose poison bit reads carry AWUSER
lint_off -rule UNUSEDSIGNAL -file "*rtl/memport/au_mem_master.sv" -match "*ar_head*"

// The address functions take the whole register struct and the bias table size
// as a plain integer, and each reads the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/memport/au_mem_pkg.sv" -match "*cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/memport/au_mem_pkg.sv" -match "*granules*"

// The client counts serve the top level and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/memport/au_mem_pkg.sv"
