[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS au_fifo.sv au_fv_queue_tracker.sv fifo_order.sv --top fifo_order_fv
prep -top fifo_order_fv

[files]
rtl/common/au_fifo.sv
rtl/include/au_assert.svh
dv/formal/au_fv_queue_tracker.sv
dv/formal/fifo_order.sv
