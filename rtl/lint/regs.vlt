`verilator_config

// Assertions name the resets in disable iff, which Verilator counts as a
// synchronous use of an asynchronous reset. No logic uses them that way.
lint_off -rule SYNCASYNCNET -file "*rtl/regs/*" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/regs/*" -match "*presetn_i*"
lint_off -rule SYNCASYNCNET -file "*rtl/top/au_dcoh.sv" -match "*presetn_i*"
lint_off -rule SYNCASYNCNET -file "*rtl/regs/*" -match "*core_rst_n*"

// The core reset is synchronized into the APB domain by a flop chain whose
// output is the asynchronous reset of the handshake flops there.
lint_off -rule SYNCASYNCNET -file "*rtl/common/au_sync.sv" -match "*u_core_reset_sync.stage_q*"

// PPROT is ignored by the configuration port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/au_regs.sv" -match "*'pprot_i'*"

// Clears reach only the W1C fields, and class 0 (no error) has no status bit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/au_regs.sv" -match "*'clear_bits'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/au_regs.sv" -match "*'err_class_seen'*"

// Registers are word addressed, so the byte offset's low bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/au_regs_pkg.sv" -match "*'offset'*"
