#!/usr/bin/env bash
# Prove mutant M27 equivalent to the original memory ports with eqy
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
build_root=${BUILD_DIR:-build}
case "$build_root" in
  /*) ;;
  *) build_root="$root/$build_root" ;;
esac
work="$build_root/mutants/equiv/M27"
file=rtl/memport/au_mem_port.sv
line=171
old='      for (int other = 0; other < CacheClients; other++) begin'
new='      for (int other = 0; other <= CacheClients; other++) begin'

# Apply the row to a copy, checking the line first
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/rtl"
if [ "$(sed -n "${line}p" "$work/$file")" != "$old" ]; then
  echo "M27: line $line of $file no longer holds the old text"
  exit 2
fi
NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
  "$root/$file" >"$work/$file"

sources() {
  local base=$1
  echo "-I $base/rtl/include $base/rtl/pkg/au_pkg.sv $base/rtl/common/au_fifo.sv" \
    "$base/rtl/common/au_prio_enc.sv $base/rtl/common/au_rr_arb.sv" \
    "$base/rtl/common/au_ram_1r1w.sv $base/rtl/memport/au_mem_pkg.sv" \
    "$base/rtl/memport/au_mem_write_table.sv $base/rtl/memport/au_mem_master.sv" \
    "$base/rtl/memport/au_mem_port.sv"
}

# The mutated line is in the top module, so its masters and write table stay
# black boxes and only its own logic is compared
cat >"$work/M27.eqy" <<CONFIG
[gold]
read_slang -D SYNTHESIS $(sources "$root") --top au_mem_port --keep-hierarchy
blackbox au_mem_master* au_mem_write_table*
prep -top au_mem_port

[gate]
read_slang -D SYNTHESIS $(sources "$work") --top au_mem_port --keep-hierarchy
blackbox au_mem_master* au_mem_write_table*
prep -top au_mem_port

[strategy sat]
use sat
depth 2
CONFIG

echo "M27: eqy on au_mem_port"
cd "$work"
TMPDIR=/tmp eqy -f -d eqy M27.eqy
echo "M27: equivalent"
