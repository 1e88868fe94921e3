[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS au_credit_tx.sv au_credit_rx.sv credit_loop.sv --top credit_loop_fv
prep -top credit_loop_fv

[files]
rtl/common/au_credit_tx.sv
rtl/common/au_credit_rx.sv
rtl/include/au_assert.svh
dv/formal/credit_loop.sv
