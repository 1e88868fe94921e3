`verilator_config

// The table word and bit helpers take whole granule numbers and use one field
lint_off -rule UNUSEDSIGNAL -file "*rtl/bias/au_bias_table.sv" -match "*function variable*'granule'*"

// The flip engine reads only the window base and the granule size of the
// configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/bias/au_bias_flip.sv" -match "*'cfg_i'*"


// With one response lane the error pick has a single input, and its index is
// not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/bias/au_bias_flip.sv" -match "*'err_pick'*"

// The walk step decision reads the hit flag and the reserved ways of the MSHR
// lookup, not the rest of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/maint/au_walk_decide.sv" -match "*'mshr_i'*"

// The hold names the waiting step by its address, and only its set bits
// select the held set
lint_off -rule UNUSEDSIGNAL -file "*rtl/maint/au_walk_decide.sv" -match "*'hold_addr_i'*"
