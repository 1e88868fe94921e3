#!/usr/bin/env bash
# Bias table and flip engine unit test
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/pkg/au_cxl_pkg.sv rtl/common/au_prio_enc.sv \
  rtl/common/au_ram_1r1w.sv rtl/bias/au_bias_table.sv rtl/bias/au_bias_flip.sv \
  rtl/bias/au_bias.sv dv/unit/bias/tb_au_bias.sv

bench_config large tb_au_bias
bench_config small tb_au_bias +define+AU_BUILD_SMALL
bench_config grid64 tb_au_bias +define+AU_BUILD_SMALL +define+AU_TB_SETS=64 \
  +define+AU_TB_GRANULES=1024 +define+AU_TB_RSP_LANES=2

bench_run bias "$@"
