[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS au_pkg.sv au_mem_pkg.sv au_prio_enc.sv au_mem_write_table.sv mem_write_table.sv --top mem_write_table_fv
prep -top mem_write_table_fv

[files]
rtl/pkg/au_pkg.sv
rtl/memport/au_mem_pkg.sv
rtl/common/au_prio_enc.sv
rtl/memport/au_mem_write_table.sv
rtl/include/au_assert.svh
dv/formal/mem_write_table.sv
