+incdir+rtl/include
rtl/pkg/au_pkg.sv
rtl/pkg/au_cxl_pkg.sv
rtl/common/au_secded_pkg.sv
rtl/common/au_ram_macro_pkg.sv
rtl/common/au_queue_order_check.sv
rtl/common/au_fifo.sv
rtl/common/au_credit_tx.sv
rtl/common/au_credit_rx.sv
rtl/common/au_rr_arb.sv
rtl/common/au_prio_enc.sv
rtl/common/au_secded_enc.sv
rtl/common/au_secded_dec.sv
rtl/common/au_plru_tree.sv
rtl/common/au_ram_1rw.sv
rtl/common/au_ram_1r1w.sv
rtl/common/au_sync.sv
