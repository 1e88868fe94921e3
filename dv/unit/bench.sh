# Unit bench runner, sourced by dv/unit/*/run.sh

source "$(dirname "${BASH_SOURCE[0]}")/../lib.sh"

bench_sources=()
bench_names=()
declare -A bench_top
declare -A bench_options

# Add source files. A path under rtl/ follows RTL_ROOT, and a pattern is
# expanded there. A file named twice keeps its first place.
#
# RTL files are named relative to the parent of the RTL folder, where the
# builds run. The generated C++ of a mutant's copy then differs from that of
# the product only in the mutated module, so the object cache serves the rest.
bench_add() {
  local item file known
  local files=()
  for item in "$@"; do
    case "$item" in
      rtl/*)
        files=()
        for file in "$au_rtl"/${item#rtl/}; do
          files+=("rtl/${file#"$au_rtl"/}")
        done
        ;;
      *) files=("$au_root"/$item) ;;
    esac
    for file in "${files[@]}"; do
      for known in "${bench_sources[@]}"; do
        [ "$known" = "$file" ] && continue 2
      done
      bench_sources+=("$file")
    done
  done
}

# Declare a configuration: its name, its top module, and its defines and
# further files
bench_config() {
  local name=$1
  bench_names+=("$name")
  bench_top[$name]=$2
  shift 2
  bench_options[$name]="$*"
}

# Run every configuration once per set of plusargs given here, instead of
# once, for example at two clock ratios
bench_runs=()
bench_plusargs() {
  bench_runs=("$@")
}

# Build and run one configuration, and leave its verdict in OUT/NAME.result.
# RUNS holds the plusargs of each run, separated by semicolons.
#   bench_one OUT NAME TOP RUNS [VERILATOR ARGUMENTS...]
bench_one() {
  local out=$1
  local name=$2
  local top=$3
  local runs=()
  IFS=';' read -r -a runs <<<"$4"
  shift 4
  [ "${#runs[@]}" -eq 0 ] && runs=("")
  local label="${out##*/} $name"
  local started built cause rc verdict index log plusargs coverage
  started=$(date +%s)
  rm -f "$out/$name.result" "$out/$name".run*.dat
  cd "$(dirname "$au_rtl")" || return

  # A mutant needs only one failing configuration
  if bench_stopped "$out"; then
    echo "=== $label: skipped, another configuration failed"
    echo "skipped" >"$out/$name.result"
    return
  fi

  echo "=== $label: build"
  if ! au_timed "$out/$name.build.cpu" au_build_sim "$out/$name" "$top" "$out/$name.build.log" \
    -Irtl/include "$@"; then
    cause=$(au_build_cause "$out/$name.build.log" "$out")
    echo "=== $label: BUILD FAILED, $cause (see $out/$name.build.log)"
    tail -20 "$out/$name.build.log" | au_print
    echo "build failed ($cause)" >"$out/$name.result"
    touch "$out/failed"
    return
  fi
  built="build $(au_since "$started") s, $(au_cpu "$out/$name.build.cpu") CPU s"
  if bench_stopped "$out"; then
    echo "=== $label: built, not run, another configuration failed"
    echo "skipped" >"$out/$name.result"
    bench_drop "$out" "$name"
    return
  fi

  # Under BENCH_FAIL_FAST, stop the simulation as soon as another one fails
  verdict=passed
  for index in "${!runs[@]}"; do
    plusargs=${runs[$index]}
    log="$out/$name.run.log"
    [ "${#runs[@]}" -gt 1 ] && log="$out/$name.run$((index + 1)).log"
    echo "=== $label: run (seed $au_seed${plusargs:+, $plusargs})"
    started=$(date +%s)
    coverage=$(au_coverage_plusarg "${log%.log}.dat")
    # shellcheck disable=SC2086
    au_timed "$log.cpu" bench_simulate "$out" "$log" "$out/$name/$top" $plusargs $coverage
    rc=$?
    au_print <"$log"
    if [ "$rc" -eq 0 ] && ! grep -q "%Error" "$log" &&
      tail -n 5 "$log" | grep -qE "^[0-9]+ passed, 0 failed"; then
      verdict=passed
    elif [ "$rc" -eq 143 ] && bench_stopped "$out"; then
      verdict=skipped
      echo "=== $label: stopped, another configuration failed"
    else
      verdict=failed
    fi
    echo "=== $label: $verdict (exit $rc, $built, run $(au_since "$started") s," \
      "$(au_cpu "$log.cpu") CPU s)"
    [ "$verdict" = passed ] || break
  done
  echo "$verdict" >"$out/$name.result"
  [ "$verdict" = passed ] || [ "$verdict" = skipped ] || touch "$out/failed"
  bench_drop "$out" "$name"
}

# True when fail-fast is on and a configuration has failed
bench_stopped() {
  [ -n "${BENCH_FAIL_FAST:-}" ] && [ -e "$1/failed" ]
}

# Run one simulation, polling for the failure of another under BENCH_FAIL_FAST
#   bench_simulate OUT LOG SIMULATION [PLUSARGS...]
bench_simulate() {
  local out=$1
  local log=$2
  local simulation=$3
  local pid
  shift 3
  set -- "$simulation" +verilator+rand+reset+2 +verilator+seed+"$au_seed" +seed="$au_seed" "$@"
  if [ -z "${BENCH_FAIL_FAST:-}" ]; then
    "$@" >"$log" 2>&1
    return
  fi
  "$@" >"$log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    if [ -e "$out/failed" ]; then
      kill "$pid" 2>/dev/null
      break
    fi
    sleep 0.2
  done
  wait "$pid"
}

# Remove the object folder of a configuration once it has run, keeping its
# logs, when DROP_OBJECTS is set
bench_drop() {
  [ -n "${DROP_OBJECTS:-}" ] && rm -rf "${1:?}/${2:?}"
  return 0
}

# Build and run the named configurations, or all of them, in parallel.
# Exits 2 when a build failed, 1 when a test failed and 0 otherwise.
bench_run() {
  local unit=$1
  shift
  local names=("$@")
  local out="$au_build/$unit"
  local name count passed failed skipped build_failed result job
  [ "${#names[@]}" -eq 0 ] && names=("${bench_names[@]}")
  for name in "${names[@]}"; do
    if [ -z "${bench_top[$name]:-}" ]; then
      echo "=== $unit: unknown configuration $name (known: ${bench_names[*]})"
      exit 2
    fi
  done

  # One job per configuration
  rm -rf "$out/jobs" "$out/failed"
  mkdir -p "$out/jobs"
  count=0
  for name in "${names[@]}"; do
    count=$((count + 1))
    # shellcheck disable=SC2086
    au_job "$out/jobs/$(printf '%03d' "$count").job" "${BASH_SOURCE[0]}" bench_one "$out" "$name" \
      "${bench_top[$name]}" "$(IFS=';' && echo "${bench_runs[*]}")" "${bench_sources[@]}" \
      ${bench_options[$name]}
  done
  # Under BENCH_SERIAL the configurations run one after another in the order
  # given, so that with BENCH_FAIL_FAST the first failure saves the rest
  if [ -n "${BENCH_SERIAL:-}" ]; then
    echo "=== $unit: ${#names[@]} configurations, one after another (${names[*]})"
    for job in "$out"/jobs/*.job; do
      bash "$job"
    done
  else
    echo "=== $unit: ${#names[@]} configurations (${names[*]})"
    au_run_jobs "$out/jobs"
  fi

  # Count the verdicts
  passed=0
  failed=0
  skipped=0
  build_failed=0
  for name in "${names[@]}"; do
    result=$(cat "$out/$name.result" 2>/dev/null || echo "no result")
    case "$result" in
      passed) passed=$((passed + 1)) ;;
      skipped) skipped=$((skipped + 1)) ;;
      "build failed"*)
        failed=$((failed + 1))
        build_failed=1
        echo "=== $unit $name: $result"
        ;;
      *)
        failed=$((failed + 1))
        [ "$result" = failed ] || echo "=== $unit $name: $result"
        ;;
    esac
  done
  if [ "$skipped" -gt 0 ]; then
    echo "$unit: $passed passed, $failed failed, $skipped skipped"
  else
    echo "$unit: $passed passed, $failed failed"
  fi
  [ "$build_failed" -ne 0 ] && exit 2
  [ "$failed" -ne 0 ] && exit 1
  exit 0
}
