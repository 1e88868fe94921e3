#!/usr/bin/env bash
# Common cell unit tests, one bench per cell
source "$(dirname "$0")/../bench.sh"

bench_add rtl/common/au_secded_pkg.sv rtl/common/au_*.sv dv/unit/common/au_tb_pkg.sv

for cell in fifo credit rr_arb prio_enc secded plru_tree ram sync; do
  bench_config "$cell" "tb_au_$cell" "$au_root/dv/unit/common/tb_au_$cell.sv"
done

# Map a bench or cell name (fifo, tb_au_fifo, secded_dec) to its bench
bench_of() {
  local name=${1#tb_}
  name=${name#au_}
  name=${name%.sv}
  case "$name" in
    credit_rx | credit_tx) name=credit ;;
    secded_enc | secded_dec | secded_pkg) name=secded ;;
    ram_1rw | ram_1r1w) name=ram ;;
  esac
  echo "$name"
}

benches=()
for name in "$@"; do
  benches+=("$(bench_of "$name")")
done
bench_run common "${benches[@]}"
