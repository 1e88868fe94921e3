[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS au_pkg.sv au_cxl_pkg.sv au_ram_macro_pkg.sv au_snoop_pkg.sv au_prio_enc.sv au_rr_arb.sv au_fifo.sv au_ram_1r1w.sv au_snoop.sv snoop_response.sv --top snoop_response_fv
prep -top snoop_response_fv

[files]
rtl/pkg/au_pkg.sv
rtl/pkg/au_cxl_pkg.sv
rtl/common/au_ram_macro_pkg.sv
rtl/snoop/au_snoop_pkg.sv
rtl/common/au_prio_enc.sv
rtl/common/au_rr_arb.sv
rtl/common/au_fifo.sv
rtl/common/au_ram_1r1w.sv
rtl/snoop/au_snoop.sv
rtl/include/au_assert.svh
dv/formal/snoop_response.sv
