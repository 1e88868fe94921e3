# Build and run steps shared by the test runners

au_root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)

# Resolve a path from the environment against the repository
au_path() {
  case "$1" in
    /*) echo "$1" ;;
    *) echo "$au_root/$1" ;;
  esac
}

au_rtl=$(au_path "${RTL_ROOT:-rtl}")
au_build=$(au_path "${BUILD_DIR:-build}")
au_seed=${SEED:-1}

# Share compiled objects between builds, so the Verilator runtime is compiled
# once and a build whose sources did not change relinks in seconds
if command -v ccache >/dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$au_build/ccache}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  au_objcache=ccache
else
  au_objcache=
fi

# Compile the generated C++ with light optimization. Most tests run for
# seconds, while -Os (the Verilator default) takes several times longer to
# compile the large generated functions.
au_opt=${VERILATOR_OPT:--O1}

# Build with line, branch and cover-point coverage when COVERAGE is 1. Every
# run then writes its own data file, which make coverage merges. The
# testbench's own files are left out of the instrumentation.
au_coverage=${COVERAGE:-0}
au_coverage_args() {
  [ "$au_coverage" = 1 ] || return 0
  printf '%s\n' --coverage-line --coverage-user "$au_root/dv/coverage/testbench.vlt"
}

# Name the coverage data file of a run, as a plusarg, when coverage is on
#   au_coverage_plusarg FILE
au_coverage_plusarg() {
  [ "$au_coverage" = 1 ] || return 0
  rm -f "$1"
  echo "+verilator+coverage+file+$1"
}

# Run make, in the job slots of a calling make when there is one, otherwise
# with JOBS jobs, the -j of a calling make, or as many jobs as cores
au_make() {
  local jobs=${JOBS:-}
  if [[ " ${MAKEFLAGS:-}" == *--jobserver-auth* ]]; then
    make "$@"
    return
  fi
  if [ -z "$jobs" ] && [[ " ${MAKEFLAGS:-}" =~ \ -j([0-9]+) ]]; then
    jobs=${BASH_REMATCH[1]}
  fi
  make -j "${jobs:-$(nproc)}" "$@"
}

# Run every .job script of a folder in parallel
au_run_jobs() {
  au_make -s -k --no-print-directory -f "$au_root/dv/jobs.mk" JOB_DIR="$1" all
}

# Copy standard input one line per write, so that runners printing at the
# same time never split each other's lines
au_print() {
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    printf '%s\n' "$line"
  done
}

# Write a job script that sources a script and calls one of its functions
#   au_job FILE SCRIPT FUNCTION [ARGUMENTS...]
au_job() {
  local file=$1
  local script=$2
  shift 2
  {
    printf 'source %q\n' "$script"
    printf '%q ' "$@"
    printf '\n'
  } >"$file"
}

# Verilate one simulation into a folder and compile it there
#   au_build_sim FOLDER TOP LOG [VERILATOR ARGUMENTS...]
# The executable is FOLDER/TOP.
au_build_sim() {
  local folder=$1
  local top=$2
  local log=$3
  shift 3
  local coverage=()
  mapfile -t coverage < <(au_coverage_args)
  {
    verilator --cc --exe --main --timing --assert \
      --x-initial unique --x-assign unique \
      -Wno-fatal -Wno-lint -Wno-style "${coverage[@]}" \
      --top-module "$top" --Mdir "$folder" -o "$top" "$@" &&
      au_sequence_rules "$folder" >"$folder/au_sequence.mk" &&
      au_make -s --no-print-directory -C "$folder" -f "V$top.mk" -f au_sequence.mk \
        OBJCACHE="$au_objcache" OPT_FAST="$au_opt"
  } >"$log" 2>&1
}

# Compile the generated files that hold a large initial-block coroutine at
# -O0. The top-level harness includes every test sequence in one initial
# block, which Verilator turns into a single function of about 90,000 lines:
# gcc needs more than eight CPU minutes for it at -O1 and under one at -O0, and the
# sequence itself takes a small share of the simulation.
au_sequence_rules() {
  local file object
  for file in "$1"/*.cpp; do
    [ "$(stat -c %s "$file")" -gt 4000000 ] || continue
    grep -q -E '^VlCoroutine .*___eval_initial__' "$file" || continue
    object=$(basename "${file%.cpp}").o
    printf '%s: override OPT_FAST := -O0\n' "$object"
    printf '%s: override VK_PCH_I_FAST :=\n' "$object"
  done
}

# Seconds since a start time taken with date +%s
au_since() {
  echo $(($(date +%s) - $1))
}

# Run a command and write the CPU seconds (user and system, its children
# included) that it used to a file
#   au_timed FILE COMMAND [ARGUMENTS...]
au_timed() {
  local file=$1
  shift
  local TIMEFORMAT='%U %S'
  { time "$@" 2>&4; } 4>&2 2>"$file"
}

# Read the CPU seconds written by au_timed, rounded to whole seconds
au_cpu() {
  awk '{ printf "%d", $1 + $2 + 0.5 }' "$1" 2>/dev/null || echo 0
}

# Name the cause of a failed build from its log: a full disk or a compiler
# killed by the system (most often for memory) is not a fault of the design
au_build_cause() {
  local log=$1
  local folder=$2
  local free
  free=$(df -Pk "$folder" 2>/dev/null | awk 'NR == 2 { print $4 }')
  if grep -q -i "no space left on device" "$log" || [ "${free:-1048576}" -lt 65536 ]; then
    echo "disk full"
  elif grep -q -E "Killed signal terminated program|internal compiler error: Killed|Killed$" "$log"; then
    echo "compiler killed"
  elif grep -q "%Error" "$log"; then
    echo "Verilator error"
  else
    echo "C++ compile error"
  fi
}

# Run one top-level test and leave its verdict in OUT/NAME.SEED.result
#   au_top_test SIMULATION OUT LABEL NAME SEED [MARK]
# A test marked known is one that fails on the design as it stands; it still
# runs, and its failure is counted apart so that it does not fail the run.
au_top_test() {
  local simulation=$1
  local out=$2
  local label=$3
  local name=$4
  local seed=$5
  local mark=${6:-}
  local log="$out/$name.$seed.log"
  local started rc verdict
  started=$(date +%s)
  local coverage
  rm -f "$out/$name.$seed.result"
  coverage=$(au_coverage_plusarg "$out/coverage/$name.$seed.dat")
  echo "=== $label: $name (seed $seed)"
  # shellcheck disable=SC2086
  au_timed "$out/$name.$seed.cpu" timeout "${TEST_TIMEOUT:-1200}" "$simulation" +test="$name" \
    +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" $coverage ${PLUSARGS:-} >"$log" 2>&1
  rc=$?
  grep -E 'MEASURED|REF ERROR|HOST|FAILED|PASSED|Assertion|assertion' "$log" | head -20 | au_print
  if [ "$rc" -eq 0 ] && grep -q "^TEST $name PASSED" "$log"; then
    verdict=passed
    [ "$mark" = known ] && echo "=== $label: $name passed although listed as a known failure"
  elif [ "$mark" = known ]; then
    verdict=known
    echo "=== $label: $name FAILED, a known failure (exit $rc, log $log)"
  else
    verdict=failed
    echo "=== $label: $name FAILED (exit $rc, log $log)"
  fi
  echo "=== $label: $name (seed $seed) $verdict in $(au_since "$started") s," \
    "$(au_cpu "$out/$name.$seed.cpu") CPU s"
  echo "$verdict" >"$out/$name.$seed.result"
}
