#!/usr/bin/env bash
# MSHR file unit test on the large, small and tiny builds
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/pkg/au_cxl_pkg.sv rtl/common/au_fifo.sv \
  rtl/common/au_queue_order_check.sv \
  rtl/common/au_ram_1r1w.sv rtl/memport/au_mem_pkg.sv rtl/mshr/au_mshr_pkg.sv rtl/mshr/au_mshr_id_queue.sv \
  rtl/mshr/au_mshr_info_ram.sv rtl/mshr/au_mshr_lookup.sv rtl/mshr/au_mshr_runner.sv \
  rtl/mshr/au_mshr_alloc.sv rtl/mshr/au_mshr_send.sv rtl/mshr/au_mshr_data.sv rtl/mshr/au_mshr_finish.sv \
  rtl/mshr/au_mshr.sv dv/unit/mshr/tb_au_mshr.sv

bench_config large tb_au_mshr
bench_config small tb_au_mshr +define+AU_BUILD_SMALL
bench_config tiny tb_au_mshr +define+AU_TB_MSHR_TINY

bench_run mshr "$@"
