#!/usr/bin/env bash
# Tag pipeline and arbiter unit test
source "$(dirname "$0")/../bench.sh"

bench_add rtl/pkg/au_pkg.sv rtl/memport/au_mem_pkg.sv rtl/dmhome/au_dm_pkg.sv \
  rtl/common/au_secded_pkg.sv rtl/common/au_prio_enc.sv rtl/common/au_rr_arb.sv \
  rtl/common/au_plru_tree.sv rtl/common/au_ram_1r1w.sv rtl/common/au_secded_enc.sv \
  rtl/common/au_secded_dec.sv rtl/arb/au_req_replay.sv rtl/arb/au_req_arb.sv \
  rtl/tag/au_tag_init.sv rtl/tag/au_tag_array.sv rtl/tag/au_tag_decide.sv \
  rtl/tag/au_home_decide.sv rtl/snoop/au_snoop_decide.sv rtl/maint/au_walk_decide.sv \
  rtl/tag/au_tag_pipe.sv dv/unit/tag/tb_au_tag_pipe.sv

bench_config tiny tb_au_tag_pipe +define+TB_CFG_TINY
bench_config large tb_au_tag_pipe
bench_config small tb_au_tag_pipe +define+AU_BUILD_SMALL

bench_run tag "$@"
