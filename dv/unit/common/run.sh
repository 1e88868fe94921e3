#!/usr/bin/env bash
# Build and run the common cell unit tests
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/common"
seed=${SEED:-1}
jobs=${JOBS:-4}
benches=${*:-"tb_au_fifo tb_au_credit tb_au_rr_arb tb_au_prio_enc tb_au_secded tb_au_plru_tree tb_au_ram tb_au_sync"}

# Packages first, then every cell
sources=("$root/rtl/common/au_secded_pkg.sv")
for file in "$root"/rtl/common/au_*.sv; do
  case "$file" in
    *_pkg.sv) ;;
    *) sources+=("$file") ;;
  esac
done

mkdir -p "$build"
status=0

for bench in $benches; do
  echo "=== $bench: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" \
      -I"$root/rtl/include" \
      --top-module "$bench" --Mdir "$build/$bench" -o "$bench" \
      "${sources[@]}" \
      "$root/dv/unit/common/au_tb_pkg.sv" "$root/dv/unit/common/$bench.sv" \
      >"$build/$bench.build.log" 2>&1; then
    echo "=== $bench: BUILD FAILED (see $build/$bench.build.log)"
    tail -20 "$build/$bench.build.log"
    status=1
    continue
  fi

  echo "=== $bench: run (seed $seed)"
  "$build/$bench/$bench" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    2>&1 | tee "$build/$bench.log"
  rc=${PIPESTATUS[0]}
  if [ "$rc" -ne 0 ] || ! tail -n 5 "$build/$bench.log" | grep -q "^[0-9]* passed, 0 failed"; then
    echo "=== $bench: FAILED (exit $rc)"
    status=1
  else
    echo "=== $bench: passed"
  fi
done

if [ "$status" -eq 0 ]; then
  echo "common unit tests: all passed"
else
  echo "common unit tests: FAILURES"
fi
exit "$status"
