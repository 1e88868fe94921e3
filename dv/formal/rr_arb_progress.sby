[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS au_prio_enc.sv au_rr_arb.sv rr_arb_progress.sv --top rr_arb_progress_fv
prep -top rr_arb_progress_fv

[files]
rtl/common/au_rr_arb.sv
rtl/common/au_prio_enc.sv
rtl/include/au_assert.svh
dv/formal/rr_arb_progress.sv
