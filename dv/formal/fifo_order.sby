[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS au_fifo.sv fifo_order.sv --top fifo_order_fv
prep -top fifo_order_fv

[files]
rtl/common/au_fifo.sv
rtl/include/au_assert.svh
dv/formal/fifo_order.sv
