[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS au_pkg.sv au_prio_enc.sv au_req_replay.sv replay_order.sv --top replay_order_fv
prep -top replay_order_fv

[files]
rtl/pkg/au_pkg.sv
rtl/common/au_prio_enc.sv
rtl/arb/au_req_replay.sv
rtl/include/au_assert.svh
dv/formal/replay_order.sv
