#!/usr/bin/env bash
# Build and run the accelerator port unit test on both builds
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
build="$build_root/port"
seed=${SEED:-1}
jobs=${JOBS:-4}
builds=${BUILDS:-"large small"}

sources=("$rtl/pkg/au_pkg.sv" "$rtl/pkg/au_cxl_pkg.sv")
for file in "$rtl"/common/au_*.sv; do
  case "$file" in
    *_pkg.sv) sources=("$file" "${sources[@]}") ;;
    *) sources+=("$file") ;;
  esac
done
sources+=("$rtl/port/au_axi_burst_pkg.sv")
for file in "$rtl"/port/au_axi_*.sv; do
  case "$file" in
    *_pkg.sv) ;;
    *) sources+=("$file") ;;
  esac
done

mkdir -p "$build"
build_failed=0
test_failed=0

for variant in $builds; do
  defines=()
  if [ "$variant" = small ]; then
    defines=(+define+AU_BUILD_SMALL)
  fi
  echo "=== port $variant: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" "${defines[@]}" \
      -I"$rtl/include" \
      --top-module tb_au_axi_port --Mdir "$build/$variant" -o tb_au_axi_port \
      "${sources[@]}" "$root/dv/unit/port/tb_au_axi_port.sv" \
      >"$build/$variant.build.log" 2>&1; then
    echo "=== port $variant: BUILD FAILED (see $build/$variant.build.log)"
    tail -20 "$build/$variant.build.log"
    build_failed=1
    continue
  fi

  echo "=== port $variant: run (seed $seed)"
  "$build/$variant/tb_au_axi_port" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed" 2>&1 | tee "$build/$variant.log"
  if ! grep -q " passed, 0 failed" "$build/$variant.log" || grep -q "%Error" "$build/$variant.log"; then
    echo "=== port $variant: FAILED"
    test_failed=1
  fi
done

# Exit 2 for a build failure and 1 for a failed check
if [ "$build_failed" -ne 0 ]; then
  exit 2
fi
exit $test_failed
