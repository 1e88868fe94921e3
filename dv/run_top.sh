#!/usr/bin/env bash
# Build one top-level simulation and run its tests
#
# Usage: dv/run_top.sh [--build] BUILD [--list NAME] [TEST[:SEED] ...]
#   BUILD is large, small, pnr, gate, selftest, selftest_small or a grid point
#   grid_WAYS_SETS_PORTS_WIDTH_MSHRS. Without tests, the list
#   dv/tests/cases/list_BUILD.txt is run (list_grid.txt for grid points), or
#   with --list NAME other than ci, dv/tests/cases/list_NAME_BUILD.txt.
#   SEED defaults to 1. A list line that starts with + is a plusarg given to
#   every test of the list, after those of PLUSARGS. The tests run in
#   parallel, in the job slots of a calling make or on JOBS cores.
set -u
source "$(dirname "$0")/lib.sh"
root=$au_root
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
    large | small | pnr | gate | selftest | selftest_small | grid_*)
      build=${args[0]}
      args=("${args[@]:1}")
      ;;
  esac
fi
set -- "${args[@]}"
out="$au_build/top_$build"
rtl=$au_rtl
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
    rtl_args=(-f "$rtl/au_large.f")
    ;;
  small)
    rtl_args=(-f "$rtl/au_small.f")
    defines=(+define+AU_BUILD_SMALL)
    ;;
  pnr)
    rtl_args=(-f "$rtl/au_large.f")
    defines=(+define+AU_BUILD_PNR)
    ;;
  gate)
    # The layout build's netlist, flattened to cells, from GATE_NETLIST. The
    # netlist's top has no configuration parameter, so the one the bench
    # passes is ignored.
    [ -f "${GATE_NETLIST:-}" ] || { echo "gate: no netlist in GATE_NETLIST" >&2; exit 2; }
    rtl_args=("$rtl/pkg/au_pkg.sv" "$rtl/pkg/au_cxl_pkg.sv" "$rtl/common/au_secded_pkg.sv"
      "$rtl/memport/au_mem_pkg.sv" "$rtl/dmhome/au_dm_pkg.sv" "$rtl/regs/au_regs_pkg.sv"
      "$GATE_NETLIST"
      "$root/dv/gate/au_gate_macros.sv" -Wno-PINNOTFOUND)
    defines=(+define+AU_BUILD_PNR +define+AU_TB_GATE)
    ;;
  selftest)
    rtl_args=("$rtl/pkg/au_pkg.sv" "$rtl/pkg/au_cxl_pkg.sv")
    defines=(+define+AU_TB_SELFTEST)
    ;;
  selftest_small)
    rtl_args=("$rtl/pkg/au_pkg.sv" "$rtl/pkg/au_cxl_pkg.sv")
    defines=(+define+AU_TB_SELFTEST +define+AU_BUILD_SMALL)
    ;;
  grid_*)
    # grid_WAYS_SETS_PORTS_WIDTH_MSHRS, for example grid_4_64_1_256_8
    IFS=_ read -r _ ways sets ports width mshrs <<<"$build"
    rtl_args=(-f "$rtl/au_small.f")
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
    # Leave out the cover points on a netlist, which lacks the signals they watch
    [ "$build" = gate ] || tb_sources+=("$root/dv/cover/au_cover.sv")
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
  mapfile -t tests < <(grep -v '^\s*#' "$list" | grep -v '^\s*$' | grep -v '^\s*+')
  mapfile -t list_plusargs < <(grep '^\s*+' "$list")
  if [ ${#list_plusargs[@]} -gt 0 ]; then
    export PLUSARGS="${PLUSARGS:-} ${list_plusargs[*]}"
    echo "=== top_$build: plusargs of the list:${PLUSARGS}"
  fi
fi

# Wait for another run of the same build, such as make grid beside make test
mkdir -p "$out"
exec 9>"$out.lock"
flock 9

# The paths in a file list start with rtl/, so they are read from the parent
# of the RTL folder
cd "$(dirname "$rtl")" || exit 2
started=$(date +%s)

# Compile the C models as C, then the simulation
echo "=== top_$build: compile C models"
objects=()
for file in "${c_sources[@]}"; do
  object="$out/$(basename "${file%.c}").o"
  if ! gcc -O2 -g -Wall -fPIC -I"$vlt_include" -I"$root/dv/model" -I"$root/sw" -c "$file" -o "$object"; then
    echo "=== top_$build: C BUILD FAILED ($file)"
    echo "top_$build: 0 passed, ${#tests[@]} failed"
    exit 1
  fi
  objects+=("$object")
done

echo "=== top_$build: verilate and build (log in $out/build.log)"
# Relink every time, because make does not see changed C model objects
rm -f "$out/obj/au_tb_top"
if ! au_timed "$out/build.cpu" au_build_sim "$out/obj" au_tb_top "$out/build.log" \
  "${defines[@]}" +incdir+"$rtl/include" +incdir+"$root/dv/tests" \
  "${rtl_args[@]}" "${tb_sources[@]}" "${objects[@]}"; then
  echo "=== top_$build: BUILD FAILED, $(au_build_cause "$out/build.log" "$out")"
  grep -E '%Error' "$out/build.log" | head -20 | au_print
  echo "top_$build: 0 passed, ${#tests[@]} failed"
  exit 1
fi
echo "=== top_$build: built in $(au_since "$started") s, $(au_cpu "$out/build.cpu") CPU s"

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

# Run every test as its own process, several at once
started=$(date +%s)
rm -rf "$out/jobs" "$out/coverage"
mkdir -p "$out/jobs" "$out/coverage"
count=0
for line in "${tests[@]}"; do
  read -r entry mark <<<"$line"
  name=${entry%%:*}
  seed=1
  [ "$name" != "$entry" ] && seed=${entry#*:}
  count=$((count + 1))
  au_job "$out/jobs/$(printf '%03d' "$count").job" "$root/dv/lib.sh" au_top_test \
    "$out/obj/au_tb_top" "$out" "top_$build" "$name" "$seed" "${mark:-}"
done
au_run_jobs "$out/jobs"

# Count the verdicts in list order
for line in "${tests[@]}"; do
  read -r entry mark <<<"$line"
  name=${entry%%:*}
  seed=1
  [ "$name" != "$entry" ] && seed=${entry#*:}
  verdict=$(cat "$out/$name.$seed.result" 2>/dev/null || echo "no result")
  case "$verdict" in
    passed) passed=$((passed + 1)) ;;
    known) known=$((known + 1)) ;;
    *)
      [ "$verdict" = failed ] || echo "=== top_$build: $name (seed $seed) $verdict"
      failed=$((failed + 1))
      ;;
  esac
done

# Drop the objects once every test has run, keeping the logs
[ -n "${DROP_OBJECTS:-}" ] && rm -rf "$out/obj"

echo "=== top_$build: ${#tests[@]} tests in $(au_since "$started") s"
[ "$known" -gt 0 ] && echo "=== top_$build: $known known failures"
echo "top_$build: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
