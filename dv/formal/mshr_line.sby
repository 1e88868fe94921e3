[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS au_pkg.sv au_cxl_pkg.sv au_ram_macro_pkg.sv au_mem_pkg.sv au_mshr_pkg.sv au_prio_enc.sv au_rr_arb.sv au_fifo.sv au_ram_1r1w.sv au_mshr_lookup.sv au_mshr_id_queue.sv au_mshr_info_ram.sv au_mshr_runner.sv au_mshr_alloc.sv au_mshr_send.sv au_mshr_data.sv au_mshr_finish.sv au_mshr.sv au_fv_line_table.sv mshr_line.sv --top mshr_line_fv
prep -top mshr_line_fv

[files]
rtl/pkg/au_pkg.sv
rtl/pkg/au_cxl_pkg.sv
rtl/common/au_ram_macro_pkg.sv
rtl/memport/au_mem_pkg.sv
rtl/mshr/au_mshr_pkg.sv
rtl/common/au_prio_enc.sv
rtl/common/au_rr_arb.sv
rtl/common/au_fifo.sv
rtl/common/au_ram_1r1w.sv
rtl/mshr/au_mshr_lookup.sv
rtl/mshr/au_mshr_id_queue.sv
rtl/mshr/au_mshr_info_ram.sv
rtl/mshr/au_mshr_runner.sv
rtl/mshr/au_mshr_alloc.sv
rtl/mshr/au_mshr_send.sv
rtl/mshr/au_mshr_data.sv
rtl/mshr/au_mshr_finish.sv
rtl/mshr/au_mshr.sv
rtl/include/au_assert.svh
dv/formal/au_fv_line_table.sv
dv/formal/mshr_line.sv
