#!/usr/bin/env bash
# Build one top-level simulation and run its tests
#
# Usage: dv/run_top.sh [--build] BUILD [--list NAME] [TEST[:SEED] ...]
#   BUILD is large, small, selftest, selftest_small or a grid point
#   grid_WAYS_SETS_PORTS_WIDTH_MSHRS. Without tests, the list
#   dv/tests/cases/list_BUILD.txt is run (list_grid.txt for grid points), or
#   with --list NAME other than ci, dv/tests/cases/list_NAME_BUILD.txt.
#   SEED defaults to 1.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=large
list_name=ci
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    --build)
      build=$2
      shift 2
      ;;
    --list)
      list_name=$2
      shift 2
      ;;
    *)
      args+=("$1")
      shift
      ;;
  esac
done

# A leading build name may also be given without --build
if [ ${#args[@]} -gt 0 ]; then
  case "${args[0]}" in
    large | small | selftest | selftest_small | grid_*)
      build=${args[0]}
      args=("${args[@]:1}")
      ;;
  esac
fi
set -- "${args[@]}"
jobs=${JOBS:-4}
out="$root/build/top_$build"
vlt_include=$(verilator --getenv VERILATOR_ROOT)/include/vltstd

tb_sources=(
  "$root/dv/tb/au_tb_cfg_pkg.sv"
  "$root/dv/tb/au_tb_axi_if.sv"
  "$root/dv/tb/au_tb_axi_pkg.sv"
  "$root/dv/tb/au_tb_axi_monitor.sv"
  "$root/dv/tb/au_tb_dm_pkg.sv"
  "$root/dv/tb/au_tb_axi_mem.sv"
  "$root/dv/tb/au_tb_mem_slave.sv"
  "$root/dv/tb/au_tb_m2s.sv"
)
c_sources=("$root/dv/model/au_ref.c" "$root/dv/model/au_dm.c")
defines=()
rtl_args=()

# Pick the design or the behavioral stand-in
case "$build" in
  large)
    rtl_args=(-f "$root/rtl/au_large.f")
    ;;
  small)
    rtl_args=(-f "$root/rtl/au_small.f")
    defines=(+define+AU_BUILD_SMALL)
    ;;
  selftest)
    rtl_args=("$root/rtl/pkg/au_pkg.sv" "$root/rtl/pkg/au_cxl_pkg.sv")
    defines=(+define+AU_TB_SELFTEST)
    ;;
  selftest_small)
    rtl_args=("$root/rtl/pkg/au_pkg.sv" "$root/rtl/pkg/au_cxl_pkg.sv")
    defines=(+define+AU_TB_SELFTEST +define+AU_BUILD_SMALL)
    ;;
  grid_*)
    # grid_WAYS_SETS_PORTS_WIDTH_MSHRS, for example grid_4_64_1_256_8
    IFS=_ read -r _ ways sets ports width mshrs <<<"$build"
    rtl_args=(-f "$root/rtl/au_small.f")
    defines=(+define+AU_BUILD_SMALL +define+AU_TB_GRID +define+AU_TB_WAYS="$ways"
      +define+AU_TB_SETS="$sets" +define+AU_TB_PORTS="$ports" +define+AU_TB_DATA="$width"
      +define+AU_TB_MSHRS="$mshrs")
    ;;
  *)
    echo "unknown build $build" >&2
    exit 2
    ;;
esac
case "$build" in
  selftest*)
    tb_sources+=("$root/dv/tb/au_tb_dm_standin.sv")
    ;;
  *)
    tb_sources+=("$root/dv/tb/au_tb_cxl.sv")
    for file in "$root"/dv/model/au_host*.c; do
      c_sources+=("$file")
    done
    c_sources+=("$root/dv/tests/au_regs_dpi.c")
    ;;
esac
tb_sources+=("$root/dv/tb/au_tb_top.sv")

if [ $# -gt 0 ]; then
  tests=("$@")
else
  list="$root/dv/tests/cases/list_$build.txt"
  case "$build" in grid_*) list="$root/dv/tests/cases/list_grid.txt" ;; esac
  if [ "$list_name" != ci ]; then
    list="$root/dv/tests/cases/list_${list_name}_$build.txt"
    [ -f "$list" ] || list="$root/dv/tests/cases/list_$list_name.txt"
  fi
  mapfile -t tests < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
fi

mkdir -p "$out"
cd "$root" || exit 2

# Compile the C models as C, then the simulation
echo "=== top_$build: compile C models"
objects=()
for file in "${c_sources[@]}"; do
  object="$out/$(basename "${file%.c}").o"
  if ! gcc -O2 -g -Wall -fPIC -I"$vlt_include" -I"$root/dv/model" -I"$root/sw" -c "$file" -o "$object"; then
    echo "=== top_$build: C BUILD FAILED ($file)"
    echo "0 passed, ${#tests[@]} failed"
    exit 1
  fi
  objects+=("$object")
done

echo "=== top_$build: verilate and build (log in $out/build.log)"
# Relink every time, because make does not see changed C model objects
rm -f "$out/obj/au_tb_top"
if ! verilator --binary --timing --assert -j "$jobs" \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Wno-lint -Wno-style \
    "${defines[@]}" +incdir+"$root/rtl/include" +incdir+"$root/dv/tests" \
    --top-module au_tb_top --Mdir "$out/obj" -o au_tb_top \
    "${rtl_args[@]}" "${tb_sources[@]}" "${objects[@]}" \
    >"$out/build.log" 2>&1; then
  echo "=== top_$build: BUILD FAILED"
  grep -E '%Error' "$out/build.log" | head -20
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Run every test as its own process. A list entry marked "known" is a test
# that fails on the design as it stands; it still runs, and its failure is
# counted apart so that it does not fail the run (see the known-issues list).
passed=0
failed=0
known=0

# The behavioral builds also check the reference model alone
case "$build" in
  selftest*)
    echo "=== top_$build: ref_model_check"
    if gcc -O2 -Wall -I"$vlt_include" -I"$root/dv/model" "$root/dv/tests/au_ref_check.c" \
        "$root/dv/model/au_ref.c" -o "$out/au_ref_check" &&
        "$out/au_ref_check" >"$out/ref_model_check.log" 2>&1; then
      tail -n 1 "$out/ref_model_check.log"
      passed=$((passed + 1))
    else
      echo "=== top_$build: ref_model_check FAILED (log $out/ref_model_check.log)"
      failed=$((failed + 1))
    fi
    echo "=== top_$build: dm_model_check"
    if gcc -O2 -Wall -I"$vlt_include" -I"$root/dv/model" -I"$root/sw" "$root/dv/tests/au_dm_check.c" \
        "$root/dv/model/au_dm.c" "$root/dv/model/au_ref.c" -o "$out/au_dm_check" &&
        "$out/au_dm_check" >"$out/dm_model_check.log" 2>&1; then
      tail -n 1 "$out/dm_model_check.log"
      passed=$((passed + 1))
    else
      echo "=== top_$build: dm_model_check FAILED (log $out/dm_model_check.log)"
      failed=$((failed + 1))
    fi
    ;;
esac
for line in "${tests[@]}"; do
  read -r entry mark <<<"$line"
  name=${entry%%:*}
  seed=1
  [ "$name" != "$entry" ] && seed=${entry#*:}
  log="$out/$name.$seed.log"
  echo "=== top_$build: $name (seed $seed)"
  timeout "${TEST_TIMEOUT:-1200}" "$out/obj/au_tb_top" +test="$name" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" ${PLUSARGS:-} >"$log" 2>&1
  rc=$?
  grep -E 'MEASURED|REF ERROR|HOST|FAILED|PASSED|Assertion|assertion' "$log" | head -20
  if [ "$rc" -eq 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    passed=$((passed + 1))
    [ "${mark:-}" = known ] && echo "=== top_$build: $name passed although listed as a known failure"
  elif [ "${mark:-}" = known ]; then
    echo "=== top_$build: $name FAILED, a known failure (exit $rc, log $log)"
    known=$((known + 1))
  else
    echo "=== top_$build: $name FAILED (exit $rc, log $log)"
    failed=$((failed + 1))
  fi
done

[ "$known" -gt 0 ] && echo "=== top_$build: $known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
