#!/usr/bin/env bash
# Device-memory home unit test
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/pkg/au_cxl_pkg.sv rtl/common/au_fifo.sv \
  rtl/common/au_queue_order_check.sv \
  rtl/common/au_prio_enc.sv rtl/common/au_rr_arb.sv rtl/common/au_ram_1r1w.sv \
  rtl/common/au_credit_rx.sv rtl/common/au_credit_tx.sv rtl/memport/au_mem_pkg.sv \
  rtl/dmhome/au_dm_pkg.sv rtl/dmhome/au_dm_intake.sv rtl/dmhome/au_dm_lookup.sv \
  rtl/dmhome/au_dm_issue.sv rtl/dmhome/au_dm_send.sv rtl/dmhome/au_dm_home.sv \
  dv/unit/dmhome/tb_au_dm_home.sv

bench_config large tb_au_dm_home
bench_config small tb_au_dm_home +define+AU_BUILD_SMALL
bench_config trackers4 tb_au_dm_home +define+AU_BUILD_SMALL +define+AU_TB_TRACKERS=4

bench_run dmhome "$@"
