[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS au_data_queue.sv au_fv_queue_tracker.sv data_queue_order.sv --top data_queue_order_fv
prep -top data_queue_order_fv

[files]
rtl/data/au_data_queue.sv
rtl/include/au_assert.svh
dv/formal/au_fv_queue_tracker.sv
dv/formal/data_queue_order.sv
