#!/usr/bin/env bash
# Memory port unit test
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/common/au_fifo.sv rtl/common/au_prio_enc.sv \
  rtl/common/au_queue_order_check.sv \
  rtl/common/au_rr_arb.sv rtl/common/au_ram_1r1w.sv rtl/memport/au_mem_pkg.sv \
  rtl/memport/au_mem_write_table.sv rtl/memport/au_mem_master.sv \
  rtl/memport/au_mem_port.sv dv/unit/memport/tb_au_mem_port.sv

bench_config large tb_au_mem_port
bench_config small tb_au_mem_port +define+AU_BUILD_SMALL
bench_config slots4 tb_au_mem_port +define+AU_BUILD_SMALL +define+AU_TB_WRITE_SLOTS=4 \
  +define+AU_TB_READ_SLOTS=4

bench_run memport "$@"
