#!/usr/bin/env bash
# Build and run the common cell unit tests
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
seed=${SEED:-1}
jobs=${JOBS:-4}

# Take the RTL and build trees from the environment, relative to the repository
rtl=${RTL_ROOT:-rtl}
case "$rtl" in
  /*) ;;
  *) rtl="$root/$rtl" ;;
esac
build_root=${BUILD_DIR:-build}
case "$build_root" in
  /*) ;;
  *) build_root="$root/$build_root" ;;
esac
build="$build_root/common"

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
  echo "tb_au_$name"
}

benches=""
if [ "$#" -eq 0 ]; then
  benches="tb_au_fifo tb_au_credit tb_au_rr_arb tb_au_prio_enc tb_au_secded tb_au_plru_tree tb_au_ram tb_au_sync"
else
  for name in "$@"; do
    bench=$(bench_of "$name")
    if [ ! -f "$root/dv/unit/common/$bench.sv" ]; then
      echo "=== unknown bench or cell: $name"
      exit 2
    fi
    benches="$benches $bench"
  done
fi

# Packages first, then every cell
sources=("$rtl/common/au_secded_pkg.sv")
for file in "$rtl"/common/au_*.sv; do
  case "$file" in
    *_pkg.sv) ;;
    *) sources+=("$file") ;;
  esac
done

mkdir -p "$build"
build_failed=0
test_failed=0

for bench in $benches; do
  echo "=== $bench: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" \
      -I"$rtl/include" \
      --top-module "$bench" --Mdir "$build/$bench" -o "$bench" \
      "${sources[@]}" \
      "$root/dv/unit/common/au_tb_pkg.sv" "$root/dv/unit/common/$bench.sv" \
      >"$build/$bench.build.log" 2>&1; then
    echo "=== $bench: BUILD FAILED (see $build/$bench.build.log)"
    tail -20 "$build/$bench.build.log"
    build_failed=1
    continue
  fi

  echo "=== $bench: run (seed $seed)"
  "$build/$bench/$bench" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    2>&1 | tee "$build/$bench.log"
  rc=${PIPESTATUS[0]}
  if [ "$rc" -ne 0 ] || ! tail -n 5 "$build/$bench.log" | grep -q "^[0-9]* passed, 0 failed"; then
    echo "=== $bench: FAILED (exit $rc)"
    test_failed=1
  else
    echo "=== $bench: passed"
  fi
done

# Tell a build failure (exit 2) from a test failure (exit 1)
if [ "$build_failed" -ne 0 ]; then
  echo "common unit tests: BUILD FAILURES"
  exit 2
fi
if [ "$test_failed" -ne 0 ]; then
  echo "common unit tests: FAILURES"
  exit 1
fi
echo "common unit tests: all passed"
exit 0
