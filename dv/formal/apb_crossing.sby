[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -sv -formal au_fv_step_delay.sv
read_slang -D SYNTHESIS au_regs_pkg.sv au_sync.sv au_regs_apb.sv apb_crossing.sv --top apb_crossing_fv
prep -top apb_crossing_fv

[files]
rtl/regs/au_regs_pkg.sv
rtl/common/au_sync.sv
rtl/regs/au_regs_apb.sv
rtl/include/au_assert.svh
dv/formal/au_fv_step_delay.sv
dv/formal/apb_crossing.sv
