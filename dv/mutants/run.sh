#!/usr/bin/env bash
# Run the mutant table against the unit tests
set -u

source "$(dirname "$0")/../lib.sh"
root=$au_root
table="$root/dv/mutants/mutants.tsv"
units_file="$root/dv/mutants/units.tsv"
build_root=$au_build
out="$build_root/mutants"
limit=${MUTANT_TIMEOUT:-900}
max_waived=2

# Every mutant build shares the object cache of the main build
export CCACHE_DIR=${CCACHE_DIR:-$build_root/ccache}

# Run one row only, as a job of the parallel run below
one=
if [ "${1:-}" = --one ]; then
  one=$2
  shift 2
fi

# Pick the units, by default the enabled ones
declare -A known
declare -A enabled
while IFS=$'\t' read -r unit share control rtl seed on test; do
  case "$unit" in
    '#'* | '' | unit) continue ;;
  esac
  known[$unit]=1
  if [ "$on" = "yes" ]; then
    enabled[$unit]=1
  fi
done <"$units_file"

units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  for unit in "${!enabled[@]}"; do
    units+=("$unit")
  done
fi
for unit in "${units[@]}"; do
  if [ -z "${known[$unit]:-}" ]; then
    echo "mutants: unknown unit $unit"
    exit 2
  fi
done

# Collect the rows of those units
ids=()
declare -A row_unit row_file row_line row_operator row_old row_new row_test row_status row_reason
waived_total=0
while IFS=$'\t' read -r id unit file line class operator old new test status reason; do
  case "$id" in
    '#'* | '' | id) continue ;;
  esac
  if [ "$status" = "waived" ]; then
    waived_total=$((waived_total + 1))
  fi
  selected=0
  for wanted in "${units[@]}"; do
    if [ "$unit" = "$wanted" ]; then
      selected=1
    fi
  done
  if [ "$selected" -eq 0 ] || { [ -n "$one" ] && [ "$id" != "$one" ]; }; then
    continue
  fi
  ids+=("$id")
  row_unit[$id]=$unit
  row_file[$id]=$file
  row_line[$id]=$line
  row_operator[$id]=$operator
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_status[$id]=$status
  row_reason[$id]=${reason:-}
done <"$table"

for unit in "${units[@]}"; do
  count=0
  for id in "${ids[@]}"; do
    if [ "${row_unit[$id]}" = "$unit" ]; then
      count=$((count + 1))
    fi
  done
  if [ "$count" -eq 0 ]; then
    echo "mutants: $unit has no rows in the table; draw them first"
    exit 2
  fi
done

mkdir -p "$out"

# Apply one mutant to a copy of the RTL and run its test
run_one() {
  local id=$1
  local dir="$out/$id"
  local file=${row_file[$id]}
  local line=${row_line[$id]}
  local started rc verdict current
  started=$(date +%s)

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"

  current=$(sed -n "${line}p" "$dir/$file" 2>/dev/null)
  if [ "$current" != "${row_old[$id]}" ]; then
    echo "line gone" >"$dir/result"
    echo "mutants: $id ${row_unit[$id]} $file:$line: line gone"
    return
  fi

  NEW_TEXT=${row_new[$id]} awk -v target="$line" \
    'NR == target { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$dir/$file" >"$dir/mutated.sv"
  mv "$dir/mutated.sv" "$dir/$file"
  if [ "$(diff "$root/$file" "$dir/$file" | grep -c '^[<>]')" -ne 2 ]; then
    echo "not applied" >"$dir/result"
    echo "mutants: $id ${row_unit[$id]} $file:$line: mutant did not apply as one line"
    return
  fi

  # The row's test command is split into words on purpose
  # shellcheck disable=SC2086
  (cd "$root" && RTL_ROOT="$dir/rtl" BUILD_DIR="$dir/build" BENCH_FAIL_FAST=1 BENCH_SERIAL=1 \
    DROP_OBJECTS=1 au_timed "$dir/test.cpu" timeout -k 10 "$limit" bash ${row_test[$id]}) \
    >"$dir/test.log" 2>&1
  rc=$?

  case "$rc" in
    0) verdict="survived" ;;
    1)
      if grep -q "watchdog" "$dir/test.log"; then
        verdict="killed by watchdog"
      elif grep -q "assertion .* failed" "$dir/test.log"; then
        verdict="killed by assertion"
      else
        verdict="killed by check"
      fi
      ;;
    2) verdict="does not build ($(build_cause "$dir"))" ;;
    124 | 137) verdict="survived (wall-clock limit)" ;;
    *) verdict="error (exit $rc)" ;;
  esac
  echo "$verdict" >"$dir/result"
  echo "mutants: $id ${row_unit[$id]} $file:$line ${row_operator[$id]}: $verdict" \
    "($(($(date +%s) - started)) s, $(au_cpu "$dir/test.cpu") CPU s)"

  # Keep the logs and the mutated RTL, and drop the build objects
  find "$dir/build" -type f ! -name '*.log' ! -name '*.result' -delete 2>/dev/null
  find "$dir/build" -depth -type d -empty -delete 2>/dev/null
}

# Name the cause of a mutant's failed build from its build logs
build_cause() {
  local dir=$1
  local log cause
  cause=$(grep -o -m 1 -E "BUILD FAILED, [^(]*" "$dir/test.log" | sed 's/BUILD FAILED, //; s/ *$//')
  if [ -z "$cause" ]; then
    for log in "$dir"/build/*/*.build.log; do
      [ -f "$log" ] || continue
      grep -q -E "%Error|[Ee]rror" "$log" || continue
      cause=$(au_build_cause "$log" "$dir")
      break
    done
  fi
  echo "${cause:-cause not found}"
}

if [ -n "$one" ]; then
  run_one "$one"
  exit 0
fi

# One job per row, in the job slots of a calling make or on JOBS cores
echo "mutants: ${#ids[@]} rows of ${units[*]}, $limit s limit each"
rm -rf "$out/jobs"
mkdir -p "$out/jobs"
# Start the rows expected to run longest first: the waived and equivalent
# rows run their whole test, and the others follow the bench order of
# UNIT_ORDER, which the Makefile passes
for id in "${ids[@]}"; do
  rank=50
  bench=${row_test[$id]#dv/unit/}
  bench=${bench%%/*}
  position=10
  for name in ${UNIT_ORDER:-}; do
    [ "$name" = "$bench" ] && rank=$position
    position=$((position + 1))
  done
  case "${row_status[$id]}" in
    waived | equivalent) rank=$((rank - 10)) ;;
  esac
  printf 'bash %q --one %q %q\n' "$root/dv/mutants/run.sh" "$id" "${row_unit[$id]}" \
    >"$out/jobs/$(printf %02d "$rank")-$id.job"
done
au_run_jobs "$out/jobs"

# Count the verdicts in table order
passed=0
failed=0
waived=0
for id in "${ids[@]}"; do
  verdict=$(cat "$out/$id/result" 2>/dev/null || echo "no result")
  case "$verdict" in
    killed*) passed=$((passed + 1)) ;;
    survived*)
      case "${row_status[$id]}" in
        waived | equivalent)
          if [ -n "${row_reason[$id]}" ]; then
            waived=$((waived + 1))
            echo "mutants: $id survives, ${row_status[$id]}: ${row_reason[$id]}"
          else
            failed=$((failed + 1))
            echo "mutants: $id survives and is marked ${row_status[$id]} without a reason"
          fi
          ;;
        *)
          failed=$((failed + 1))
          echo "mutants: $id survives; add a test or prove it equivalent"
          ;;
      esac
      ;;
    "does not build (disk full)" | "does not build (compiler killed)")
      failed=$((failed + 1))
      echo "mutants: $id $verdict; free disk or memory and run it again"
      ;;
    *)
      failed=$((failed + 1))
      echo "mutants: $id $verdict; fix the table"
      ;;
  esac
done

status=0
if [ "$waived_total" -gt "$max_waived" ]; then
  echo "mutants: $waived_total rows are waived, more than the $max_waived allowed"
  status=1
fi
echo "mutants: $passed passed, $failed failed, $waived waived or equivalent"
if [ "$failed" -ne 0 ]; then
  status=1
fi
exit "$status"
