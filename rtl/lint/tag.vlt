`verilator_config

// The set and tag helpers take whole line addresses and use one field of them
lint_off -rule UNUSEDSIGNAL -file "*rtl/tag/au_tag_pipe.sv" -match "*function variable*'addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/arb/au_req_arb.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/arb/au_req_replay.sv" -match "*function variable*"

// The replay id field is sized for the largest queue; a build uses its low bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/arb/au_req_replay.sv" -match "*'result_id'*"

// The decision does not need the GO flag of the MSHR or the eviction entry id
lint_off -rule UNUSEDSIGNAL -file "*rtl/tag/au_tag_decide.sv" -match "*'mshr_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tag/au_tag_decide.sv" -match "*'evict_i'*"

// One pseudo-LRU tree chooses victims and another computes touches, so each
// leaves the other half of its outputs open
lint_off -rule PINCONNECTEMPTY -file "*rtl/tag/au_tag_decide.sv" -match "*'state_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/tag/au_tag_pipe.sv" -match "*'victim_*"

// A walk step carries no write data, so it reads only the claimed and plain
// answers of the eviction buffer
lint_off -rule UNUSEDSIGNAL -file "*rtl/maint/au_walk_decide.sv" -match "*'evict_alloc_ready_i'*"
