[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS au_pkg.sv au_cxl_pkg.sv au_ram_macro_pkg.sv au_mem_pkg.sv au_evict_pkg.sv au_prio_enc.sv au_rr_arb.sv au_fifo.sv au_ram_1r1w.sv au_host_err_queue.sv au_evict_memory.sv au_evict.sv au_fv_line_table.sv evict_line.sv --top evict_line_fv
prep -top evict_line_fv

[files]
rtl/pkg/au_pkg.sv
rtl/pkg/au_cxl_pkg.sv
rtl/common/au_ram_macro_pkg.sv
rtl/memport/au_mem_pkg.sv
rtl/evict/au_evict_pkg.sv
rtl/common/au_prio_enc.sv
rtl/common/au_rr_arb.sv
rtl/common/au_fifo.sv
rtl/common/au_ram_1r1w.sv
rtl/host/au_host_err_queue.sv
rtl/evict/au_evict_memory.sv
rtl/evict/au_evict.sv
rtl/include/au_assert.svh
dv/formal/au_fv_line_table.sv
dv/formal/evict_line.sv
