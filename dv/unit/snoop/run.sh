#!/usr/bin/env bash
# Build and run the snoop engine unit test
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)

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
build="$build_root/snoop"
seed=${SEED:-1}
jobs=${JOBS:-4}
configs=${*:-"tiny large small"}

sources=(
  "$rtl/pkg/au_pkg.sv"
  "$rtl/pkg/au_cxl_pkg.sv"
  "$rtl/snoop/au_snoop_pkg.sv"
  "$rtl/common/au_prio_enc.sv"
  "$rtl/common/au_rr_arb.sv"
  "$rtl/common/au_ram_1r1w.sv"
  "$rtl/snoop/au_snoop_decide.sv"
  "$rtl/snoop/au_snoop.sv"
  "$root/dv/unit/snoop/tb_au_snoop.sv"
)

mkdir -p "$build"
build_failed=0
test_failed=0

for config in $configs; do
  defines=()
  case "$config" in
    small) defines=(+define+AU_BUILD_SMALL) ;;
    tiny) defines=(+define+AU_BUILD_SMALL +define+TB_CFG_TINY) ;;
    large) ;;
    *) echo "unknown build $config"; exit 2 ;;
  esac
  bench="tb_au_snoop_$config"

  echo "=== $bench: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" \
      "${defines[@]}" -I"$rtl/include" \
      --top-module tb_au_snoop --Mdir "$build/$bench" -o "$bench" \
      "${sources[@]}" >"$build/$bench.build.log" 2>&1; then
    echo "=== $bench: BUILD FAILED (see $build/$bench.build.log)"
    tail -20 "$build/$bench.build.log"
    build_failed=1
    continue
  fi

  echo "=== $bench: run (seed $seed)"
  "$build/$bench/$bench" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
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
  echo "snoop engine unit tests: BUILD FAILURES"
  exit 2
fi
if [ "$test_failed" -ne 0 ]; then
  echo "snoop engine unit tests: FAILURES"
  exit 1
fi
echo "snoop engine unit tests: all passed"
exit 0
