#!/usr/bin/env bash
# Build and run the data array unit test on both builds
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/data"
seed=${SEED:-1}
jobs=${JOBS:-4}
builds=${*:-"large small"}

sources=(
  "$root/rtl/pkg/au_pkg.sv"
  "$root/rtl/common/au_secded_pkg.sv"
  "$root/rtl/common/au_fifo.sv"
  "$root/rtl/common/au_prio_enc.sv"
  "$root/rtl/common/au_rr_arb.sv"
  "$root/rtl/common/au_ram_1rw.sv"
  "$root/rtl/common/au_secded_enc.sv"
  "$root/rtl/common/au_secded_dec.sv"
  "$root/rtl/data/au_data_pkg.sv"
  "$root/rtl/data/au_data_queue.sv"
  "$root/rtl/data/au_data_bank.sv"
  "$root/rtl/data/au_data_array.sv"
  "$root/dv/unit/data/tb_au_data_array.sv"
)

mkdir -p "$build"
status=0

for size in $builds; do
  defines=()
  if [ "$size" = "small" ]; then
    defines=(+define+AU_BUILD_SMALL)
  fi
  bench="tb_au_data_array_$size"

  echo "=== $bench: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" \
      "${defines[@]}" -I"$root/rtl/include" \
      --top-module tb_au_data_array --Mdir "$build/$bench" -o "$bench" \
      "${sources[@]}" >"$build/$bench.build.log" 2>&1; then
    echo "=== $bench: BUILD FAILED (see $build/$bench.build.log)"
    tail -20 "$build/$bench.build.log"
    status=1
    continue
  fi

  echo "=== $bench: run (seed $seed)"
  "$build/$bench/$bench" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    2>&1 | tee "$build/$bench.log"
  rc=${PIPESTATUS[0]}
  if [ "$rc" -ne 0 ] || grep -q "%Error" "$build/$bench.log" ||
      ! tail -n 5 "$build/$bench.log" | grep -q "^[0-9]* passed, 0 failed"; then
    echo "=== $bench: FAILED (exit $rc)"
    status=1
  else
    echo "=== $bench: passed"
  fi
done

if [ "$status" -eq 0 ]; then
  echo "data array unit tests: all passed"
else
  echo "data array unit tests: FAILURES"
fi
exit "$status"
