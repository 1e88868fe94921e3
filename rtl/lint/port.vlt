`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/port/*" -match "*rst_ni*"

// The queue fill levels are not needed, because the push side reads only
// push_ready_o.
lint_off -rule PINCONNECTEMPTY -file "*rtl/port/au_axi_wr_data.sv" -match "*count_o*"

// Slot numbers are sized for the largest build, and each port uses only the
// bits that index its own buffers. Completions arrive already filtered by port.
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/au_axi_wr_data.sv" -match "*_wbuf_slot_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/au_axi_rob.sv" -match "*read_return_i*"

// The burst helpers take the whole burst record and read only the fields
// they need. AxCACHE[0] (bufferable) has no effect on the policy.
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/au_axi_burst_pkg.sv" -match "*function variable*"
