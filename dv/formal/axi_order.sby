[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS au_pkg.sv au_axi_order.sv axi_order.sv --top axi_order_fv
prep -top axi_order_fv

[files]
rtl/pkg/au_pkg.sv
rtl/port/au_axi_order.sv
rtl/include/au_assert.svh
dv/formal/axi_order.sv
