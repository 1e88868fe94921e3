#!/usr/bin/env bash
# Snoop engine unit test
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/pkg/au_cxl_pkg.sv rtl/snoop/au_snoop_pkg.sv \
  rtl/common/au_prio_enc.sv rtl/common/au_rr_arb.sv rtl/common/au_ram_1r1w.sv \
  rtl/common/au_queue_order_check.sv rtl/common/au_fifo.sv \
  rtl/snoop/au_snoop_decide.sv rtl/snoop/au_snoop.sv dv/unit/snoop/tb_au_snoop.sv

bench_config tiny tb_au_snoop +define+AU_BUILD_SMALL +define+TB_CFG_TINY
bench_config large tb_au_snoop
bench_config small tb_au_snoop +define+AU_BUILD_SMALL

bench_run snoop "$@"
