#!/usr/bin/env bash
# Build and run the walker and maintenance engine unit test on both builds and a grid point
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
seed=${SEED:-1}
jobs=${JOBS:-4}
builds=${*:-"large small grid64"}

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
build="$build_root/maint"

sources=(
  "$rtl/pkg/au_pkg.sv"
  "$rtl/common/au_fifo.sv"
  "$rtl/common/au_prio_enc.sv"
  "$rtl/maint/au_walk.sv"
  "$rtl/maint/au_maint.sv"
  "$root/dv/unit/maint/tb_au_maint.sv"
)

mkdir -p "$build"
build_failed=0
test_failed=0

for size in $builds; do
  case "$size" in
    large) defines=() ;;
    small) defines=(+define+AU_BUILD_SMALL) ;;
    grid64) defines=(+define+AU_BUILD_SMALL +define+AU_TB_SETS=64 +define+AU_TB_WAYS=4
            +define+AU_TB_EVICTS=3) ;;
    *) echo "unknown build $size"; exit 2 ;;
  esac
  bench="tb_au_maint_$size"

  echo "=== $bench: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" \
      "${defines[@]}" -I"$rtl/include" \
      --top-module tb_au_maint --Mdir "$build/$bench" -o "$bench" \
      "${sources[@]}" >"$build/$bench.build.log" 2>&1; then
    echo "=== $bench: BUILD FAILED (see $build/$bench.build.log)"
    tail -20 "$build/$bench.build.log"
    build_failed=1
    continue
  fi

  echo "=== $bench: run (seed $seed)"
  "$build/$bench/$bench" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    2>&1 | tee "$build/$bench.log"
  rc=${PIPESTATUS[0]}
  if [ "$rc" -ne 0 ] || grep -q "%Error" "$build/$bench.log" ||
      ! tail -n 5 "$build/$bench.log" | grep -q "^[0-9]* passed, 0 failed"; then
    echo "=== $bench: FAILED (exit $rc)"
    test_failed=1
  else
    echo "=== $bench: passed"
  fi
done

# Tell a build failure (exit 2) from a test failure (exit 1)
if [ "$build_failed" -ne 0 ]; then
  echo "walker and maintenance unit tests: BUILD FAILURES"
  exit 2
fi
if [ "$test_failed" -ne 0 ]; then
  echo "walker and maintenance unit tests: FAILURES"
  exit 1
fi
echo "walker and maintenance unit tests: all passed"
exit 0
