#!/usr/bin/env bash
# Register block unit test on both builds at two clock ratios
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/common/au_sync.sv rtl/regs/au_regs_pkg.sv rtl/regs/au_regs_apb.sv \
  rtl/regs/au_regs_errlog.sv rtl/regs/au_regs.sv dv/unit/common/au_tb_pkg.sv \
  dv/unit/regs/tb_au_regs.sv

bench_config large tb_au_regs
bench_config small tb_au_regs +define+AU_BUILD_SMALL

# APB half periods in ps against a 1000 ps core half period: slower and faster
bench_plusargs +pclk_half=3700 +pclk_half=613

bench_run regs "$@"
