[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS au_pkg.sv au_mem_pkg.sv au_prio_enc.sv au_rr_arb.sv au_evict_memory.sv evict_memory_order.sv --top evict_memory_order_fv
prep -top evict_memory_order_fv

[files]
rtl/pkg/au_pkg.sv
rtl/memport/au_mem_pkg.sv
rtl/common/au_prio_enc.sv
rtl/common/au_rr_arb.sv
rtl/evict/au_evict_memory.sv
rtl/include/au_assert.svh
dv/formal/evict_memory_order.sv
