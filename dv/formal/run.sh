#!/usr/bin/env bash
# Run the SymbiYosys proofs in parallel
set -u

source "$(dirname "${BASH_SOURCE[0]}")/../lib.sh"
out="$au_build/formal"
limit=${FORMAL_TIMEOUT:-480}

# The longest proofs start first, so that a run ends on short ones
long_proofs=(apb_crossing axi_order mem_write_table replay_order snoop_response)

# Run one proof, as a job of the parallel run below, and leave its verdict
# in OUT/NAME.result
#   formal_one NAME
formal_one() {
  local name=$1
  local started rc status verdict
  started=$(date +%s)
  cd "$au_root" || return
  echo "=== formal $name: start"
  timeout --kill-after=10 "$limit" sby -f -d "$out/$name" "dv/formal/$name.sby" \
    >"$out/$name.log" 2>&1
  rc=$?

  # Read the closing status of sby, one line per task
  status=$(grep -E 'DONE \(' "$out/$name.log" | sed -E 's/.*DONE \(([A-Z]+).*/\1/' | sort -u | tr '\n' ' ')
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    verdict="failed (no verdict within $limit s)"
  elif [ "$rc" -eq 0 ] && [ "${status% }" = PASS ]; then
    verdict=passed
  else
    verdict="failed (sby exit $rc, status ${status:-none})"
    grep -E 'summary|ERROR|Assert|assert' "$out/$name.log" | tail -12 | au_print
  fi
  echo "=== formal $name: $verdict ($(au_since "$started") s, see $out/$name.log)"
  echo "$verdict" >"$out/$name.result"
}

# A job sources this file for formal_one only
if [ "${BASH_SOURCE[0]}" != "$0" ]; then
  return 0
fi

# Every proof, or those named
names=("$@")
if [ "${#names[@]}" -eq 0 ]; then
  for name in "${long_proofs[@]}"; do
    [ -f "$au_root/dv/formal/$name.sby" ] && names+=("$name")
  done
  for file in "$au_root"/dv/formal/*.sby; do
    name=$(basename "$file" .sby)
    [[ " ${long_proofs[*]} " == *" $name "* ]] || names+=("$name")
  done
fi

# Check the tools before starting
for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "=== formal: required tool '$tool' is not available"
    echo "formal: 0 passed, ${#names[@]} failed"
    exit 1
  fi
done

# One job per proof
rm -rf "$out/jobs"
mkdir -p "$out/jobs"
count=0
for name in "${names[@]}"; do
  if [ ! -f "$au_root/dv/formal/$name.sby" ]; then
    echo "=== formal: unknown proof $name"
    echo "formal: 0 passed, ${#names[@]} failed"
    exit 1
  fi
  rm -f "$out/$name.result"
  count=$((count + 1))
  au_job "$out/jobs/$(printf '%03d' "$count").job" "$au_root/dv/formal/run.sh" formal_one "$name"
done
echo "=== formal: ${#names[@]} proofs (${names[*]}), at most $limit s each"
started=$(date +%s)
au_run_jobs "$out/jobs"

# Count the verdicts. A proof marked as a known failure in the first line
# of its .sby file still runs, and its failure is counted apart.
passed=0
failed=0
known=0
for name in "${names[@]}"; do
  result=$(cat "$out/$name.result" 2>/dev/null || echo "no result")
  mark=$(head -n 1 "$au_root/dv/formal/$name.sby" | grep -E '^# known failure' || true)
  if [ "$result" = passed ]; then
    passed=$((passed + 1))
    [ -n "$mark" ] && echo "=== formal $name: passes but is marked as a known failure; remove the mark"
  elif [ -n "$mark" ]; then
    known=$((known + 1))
    echo "=== formal $name: $result, a known failure (${mark#\# })"
  else
    failed=$((failed + 1))
    echo "=== formal $name: $result"
  fi
done
echo "=== formal: $known known failures, not counted as failed"
echo "=== formal: $(au_since "$started") s wall"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
