`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic uses it that way.
lint_off -rule SYNCASYNCNET -file "*rtl/dmhome/*" -match "*rst_ni*"

// The M2S buffers are sized to the credits, so no fill level is read, and
// the S2M and memory request queues are read by their ready outputs alone
lint_off -rule PINCONNECTEMPTY -file "*rtl/dmhome/au_dm_intake.sv" -match "*count_o*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dmhome/au_dm_send.sv" -match "*count_o*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dmhome/au_dm_issue.sv" -match "*count_o*"

// Each picker uses the index of its grant, not the one-hot vector
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmhome/au_dm_*.sv" -match "*_grant'*"

// The home reads only the fields it acts on: the outcome of its own S3
// results, the tag and data of memory answers (the master logs write errors
// itself, and the home is its only client), and the address, tag, mask, poison
// and data of a write, which invalidates the device copy whatever its snoop type
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmhome/au_dm_home.sv" -match "*result_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmhome/au_dm_home.sv" -match "*mem_rd_rsp_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmhome/au_dm_send.sv" -match "*mem_rd_rsp_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmhome/au_dm_home.sv" -match "*mem_wr_rsp_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmhome/au_dm_home.sv" -match "*rwd_head'*"

// The line RAM takes the data of a returned line, and the poison goes to the
// tracker table
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmhome/au_dm_issue.sv" -match "*host_line_i'*"
