# Unit bench runner, sourced by dv/unit/*/run.sh

source "$(dirname "${BASH_SOURCE[0]}")/../lib.sh"

bench_sources=()
bench_names=()
declare -A bench_top
declare -A bench_options

# Add source files. A path under rtl/ follows RTL_ROOT, and a pattern is
# expanded there. A file named twice keeps its first place.
bench_add() {
  local item pattern file known
  for item in "$@"; do
    case "$item" in
      rtl/*) pattern="$au_rtl/${item#rtl/}" ;;
      *) pattern="$au_root/$item" ;;
    esac
    for file in $pattern; do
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

# Build and run one configuration, and leave its verdict in OUT/NAME.result
bench_one() {
  local out=$1
  local name=$2
  local top=$3
  shift 3
  local label="${out##*/} $name"
  local started built rc verdict
  started=$(date +%s)
  rm -f "$out/$name.result"

  # A mutant needs only one failing configuration
  if [ -n "${BENCH_FAIL_FAST:-}" ] && [ -e "$out/failed" ]; then
    echo "=== $label: skipped, another configuration failed"
    echo "skipped" >"$out/$name.result"
    return
  fi

  echo "=== $label: build"
  if ! au_build_sim "$out/$name" "$top" "$out/$name.build.log" -I"$au_rtl/include" "$@"; then
    echo "=== $label: BUILD FAILED (see $out/$name.build.log)"
    tail -20 "$out/$name.build.log" | au_print
    echo "build failed" >"$out/$name.result"
    touch "$out/failed"
    return
  fi
  built=$(au_since "$started")

  echo "=== $label: run (seed $au_seed)"
  started=$(date +%s)
  "$out/$name/$top" +verilator+rand+reset+2 +verilator+seed+"$au_seed" +seed="$au_seed" \
    >"$out/$name.run.log" 2>&1
  rc=$?
  au_print <"$out/$name.run.log"
  if [ "$rc" -eq 0 ] && ! grep -q "%Error" "$out/$name.run.log" &&
    tail -n 5 "$out/$name.run.log" | grep -qE "^[0-9]+ passed, 0 failed"; then
    verdict=passed
  else
    verdict=failed
  fi
  echo "=== $label: $verdict (exit $rc, build $built s, run $(au_since "$started") s)"
  echo "$verdict" >"$out/$name.result"
  [ "$verdict" = passed ] || touch "$out/failed"
}

# Build and run the named configurations, or all of them, in parallel.
# Exits 2 when a build failed, 1 when a test failed and 0 otherwise.
bench_run() {
  local unit=$1
  shift
  local names=("$@")
  local out="$au_build/$unit"
  local name count passed failed skipped build_failed result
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
      "${bench_top[$name]}" "${bench_sources[@]}" ${bench_options[$name]}
  done
  echo "=== $unit: ${#names[@]} configurations (${names[*]})"
  au_run_jobs "$out/jobs"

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
      "build failed")
        failed=$((failed + 1))
        build_failed=1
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
