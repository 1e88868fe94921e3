#!/usr/bin/env bash
# Data array unit test on both builds
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/common/au_secded_pkg.sv rtl/common/au_fifo.sv \
  rtl/common/au_queue_order_check.sv \
  rtl/common/au_prio_enc.sv rtl/common/au_rr_arb.sv rtl/common/au_ram_1rw.sv \
  rtl/common/au_secded_enc.sv rtl/common/au_secded_dec.sv rtl/data/au_data_pkg.sv \
  rtl/data/au_data_queue.sv rtl/data/au_data_bank.sv rtl/data/au_data_array.sv \
  dv/unit/data/tb_au_data_array.sv

bench_config large tb_au_data_array
bench_config small tb_au_data_array +define+AU_BUILD_SMALL

bench_run data "$@"
