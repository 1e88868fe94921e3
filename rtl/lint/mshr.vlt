`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/mshr/*" -match "*rst_ni*"

// The queues are sized to hold every entry, so no fill level is read and the
// free list never refuses a push.
lint_off -rule PINCONNECTEMPTY -file "*rtl/mshr/au_mshr*.sv" -match "*count_o*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/mshr/au_mshr_alloc.sv" -match "*push_ready_o*"

// The run and finish queues load their stage registers from the current
// head, and their RAM reads are enabled by the same pop, so the next head is
// not needed there.
lint_off -rule PINCONNECTEMPTY -file "*rtl/mshr/au_mshr*.sv" -match "*next_*"

// Each stage selects the flop fields of the entry it works on and reads only
// the ones that stage needs. The line comes from a RAM copy instead.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mshr/au_mshr*.sv" -match "*_entry'*"

// The memory port offers a read response only to the client named in it, so
// the client field is not read again.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mshr/au_mshr_data.sv" -match "*mem_rsp_i*"
