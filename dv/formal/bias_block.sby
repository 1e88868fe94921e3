[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS au_pkg.sv au_cxl_pkg.sv au_ram_macro_pkg.sv au_prio_enc.sv au_ram_1r1w.sv au_bias_table.sv au_bias_flip.sv au_bias.sv bias_block.sv --top bias_block_fv
prep -top bias_block_fv

[files]
rtl/pkg/au_pkg.sv
rtl/pkg/au_cxl_pkg.sv
rtl/common/au_ram_macro_pkg.sv
rtl/common/au_prio_enc.sv
rtl/common/au_ram_1r1w.sv
rtl/bias/au_bias_table.sv
rtl/bias/au_bias_flip.sv
rtl/bias/au_bias.sv
rtl/include/au_assert.svh
dv/formal/bias_block.sv
