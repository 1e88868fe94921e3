#!/usr/bin/env bash
# Build and run the register block unit test on both builds at two clock ratios
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
seed=${SEED:-1}
jobs=${JOBS:-4}
builds=${*:-"large small"}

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
build="$build_root/regs"

sources=(
  "$rtl/pkg/au_pkg.sv"
  "$rtl/common/au_sync.sv"
  "$rtl/regs/au_regs_pkg.sv"
  "$rtl/regs/au_regs_apb.sv"
  "$rtl/regs/au_regs_errlog.sv"
  "$rtl/regs/au_regs.sv"
  "$root/dv/unit/common/au_tb_pkg.sv"
  "$root/dv/unit/regs/tb_au_regs.sv"
)

# APB half periods in ps against a 1000 ps core half period: slower and faster
ratios="3700 613"

mkdir -p "$build"
build_failed=0
test_failed=0

for size in $builds; do
  case "$size" in
    large) defines=() ;;
    small) defines=(+define+AU_BUILD_SMALL) ;;
    *) echo "unknown build $size"; exit 2 ;;
  esac
  bench="tb_au_regs_$size"

  echo "=== $bench: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" \
      "${defines[@]}" -I"$rtl/include" \
      --top-module tb_au_regs --Mdir "$build/$bench" -o "$bench" \
      "${sources[@]}" >"$build/$bench.build.log" 2>&1; then
    echo "=== $bench: BUILD FAILED (see $build/$bench.build.log)"
    tail -20 "$build/$bench.build.log"
    build_failed=1
    continue
  fi

  for half in $ratios; do
    log="$build/$bench.$half.log"
    echo "=== $bench: run (seed $seed, APB half period $half ps)"
    "$build/$bench/$bench" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
      +pclk_half="$half" 2>&1 | tee "$log"
    rc=${PIPESTATUS[0]}
    if [ "$rc" -ne 0 ] || grep -q "%Error" "$log" ||
        ! tail -n 5 "$log" | grep -q "^[0-9]* passed, 0 failed"; then
      echo "=== $bench: FAILED at half period $half (exit $rc)"
      test_failed=1
    else
      echo "=== $bench: passed at half period $half"
    fi
  done
done

# Tell a build failure (exit 2) from a test failure (exit 1)
if [ "$build_failed" -ne 0 ]; then
  echo "register block unit tests: BUILD FAILURES"
  exit 2
fi
if [ "$test_failed" -ne 0 ]; then
  echo "register block unit tests: FAILURES"
  exit 1
fi
echo "register block unit tests: all passed"
exit 0
