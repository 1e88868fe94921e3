#!/usr/bin/env bash
# Walker and maintenance engine unit test
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/common/au_fifo.sv rtl/common/au_prio_enc.sv \
  rtl/common/au_queue_order_check.sv \
  rtl/maint/au_walk.sv rtl/maint/au_maint.sv dv/unit/maint/tb_au_maint.sv

bench_config large tb_au_maint
bench_config small tb_au_maint +define+AU_BUILD_SMALL
bench_config grid64 tb_au_maint +define+AU_BUILD_SMALL +define+AU_TB_SETS=64 \
  +define+AU_TB_WAYS=4 +define+AU_TB_EVICTS=3

bench_run maint "$@"
