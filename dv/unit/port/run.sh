#!/usr/bin/env bash
# Accelerator port unit test on both builds
source "$(dirname "$0")/../bench.sh"

bench_add rtl/common/*_pkg.sv rtl/pkg/au_pkg.sv rtl/pkg/au_cxl_pkg.sv rtl/common/au_*.sv \
  rtl/port/au_axi_burst_pkg.sv rtl/port/au_axi_*.sv dv/unit/port/tb_au_axi_port.sv

bench_config large tb_au_axi_port
bench_config small tb_au_axi_port +define+AU_BUILD_SMALL

# The configurations may also come from BUILDS
# shellcheck disable=SC2086
[ "$#" -eq 0 ] && set -- ${BUILDS:-}
bench_run port "$@"
