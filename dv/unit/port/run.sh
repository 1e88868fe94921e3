#!/usr/bin/env bash
# Build and run the accelerator port unit test on both builds
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/port"
seed=${SEED:-1}
jobs=${JOBS:-4}
builds=${BUILDS:-"large small"}

sources=("$root/rtl/pkg/au_pkg.sv" "$root/rtl/pkg/au_cxl_pkg.sv")
for file in "$root"/rtl/common/au_*.sv; do
  case "$file" in
    *_pkg.sv) sources=("$file" "${sources[@]}") ;;
    *) sources+=("$file") ;;
  esac
done
sources+=("$root/rtl/port/au_axi_burst_pkg.sv")
for file in "$root"/rtl/port/au_axi_*.sv; do
  case "$file" in
    *_pkg.sv) ;;
    *) sources+=("$file") ;;
  esac
done

mkdir -p "$build"
status=0

for variant in $builds; do
  defines=()
  if [ "$variant" = small ]; then
    defines=(+define+AU_BUILD_SMALL)
  fi
  echo "=== port $variant: build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique -j "$jobs" "${defines[@]}" \
      -I"$root/rtl/include" \
      --top-module tb_au_axi_port --Mdir "$build/$variant" -o tb_au_axi_port \
      "${sources[@]}" "$root/dv/unit/port/tb_au_axi_port.sv" \
      >"$build/$variant.build.log" 2>&1; then
    echo "=== port $variant: BUILD FAILED (see $build/$variant.build.log)"
    tail -20 "$build/$variant.build.log"
    status=1
    continue
  fi

  echo "=== port $variant: run (seed $seed)"
  "$build/$variant/tb_au_axi_port" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed" 2>&1 | tee "$build/$variant.log"
  if ! grep -q " passed, 0 failed" "$build/$variant.log" || grep -q "%Error" "$build/$variant.log"; then
    echo "=== port $variant: FAILED"
    status=1
  fi
done

exit $status
