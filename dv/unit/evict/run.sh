#!/usr/bin/env bash
# Eviction buffer and host agent unit test on both builds and two grid points
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/pkg/au_cxl_pkg.sv rtl/common/au_fifo.sv \
  rtl/common/au_queue_order_check.sv \
  rtl/common/au_credit_tx.sv rtl/common/au_credit_rx.sv rtl/common/au_prio_enc.sv \
  rtl/common/au_rr_arb.sv rtl/common/au_ram_1r1w.sv rtl/memport/au_mem_pkg.sv \
  rtl/evict/au_evict_pkg.sv rtl/host/au_host_err_queue.sv rtl/evict/au_evict_memory.sv \
  rtl/evict/au_evict.sv rtl/host/au_host_agent.sv \
  dv/unit/evict/tb_au_evict_host.sv

# The grid points change the sizes this bench depends on
bench_config large tb_au_evict_host -I"$au_root/dv/unit/evict"
bench_config small tb_au_evict_host -I"$au_root/dv/unit/evict" +define+AU_BUILD_SMALL
bench_config evicts4 tb_au_evict_host -I"$au_root/dv/unit/evict" +define+AU_BUILD_SMALL \
  +define+AU_TB_EVICTS=4 +define+AU_TB_MSHRS=16 +define+AU_TB_REQ_LANES=2 +define+AU_TB_RSP_LANES=1
bench_config evicts12 tb_au_evict_host -I"$au_root/dv/unit/evict" +define+AU_TB_EVICTS=12 \
  +define+AU_TB_MSHRS=24 +define+AU_TB_REQ_LANES=1 +define+AU_TB_RSP_LANES=2

bench_run evict "$@"
