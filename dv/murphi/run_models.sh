#!/usr/bin/env bash
# Model-check every Murphi model in this folder with rumur.
set -u

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../.." && pwd)"
build="$root/build/murphi"
limit="${MODEL_LIMIT:-300}"

# Configurations that make model runs beside each model's own constants
extra_runs=(
  "au_protocol_bi ENABLE_WRITES=true HOST_REQUESTS=1"
  "au_protocol_bi BI_TRACKERS=1"
  "au_protocol_dm HOME_PIPELINE=true"
  "au_protocol_dm HOME_PIPELINE=true DRS_STARVED=true"
  "au_protocol_dm HOME_PIPELINE=true NDR_STARVED=true"
  "au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true"
  "au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true DRS_STARVED=true"
  "au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true NDR_STARVED=true"
)

# Configurations that must stop with the error given before the bar, because
# they take out a fix or a rule that the design depends on
fault_runs=(
  "host read returned a stale value|au_protocol_dm HOME_PIPELINE=true FIX_HELD_LINE_RETRY=false"
  "deadlock|au_protocol_dm HOME_PIPELINE=true DRS_STARVED=true WRITE_WAITS_FOR_READ=true READ_HOLD_UNTIL_DRS=true"
  "deadlock|au_protocol_dm HOME_PIPELINE=true NDR_STARVED=true HOLD_UNTIL_CMP=true"
  "host read returned a stale value|au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true FLIP_WAITS_FOR_HOLDS=false"
  "deadlock|au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true DRS_STARVED=true READ_HOLD_UNTIL_DRS=true"
  "deadlock|au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true NDR_STARVED=true HOLD_UNTIL_CMP=true"
)

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_models: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$build"

threads=()
if [ -n "${MODEL_THREADS:-}" ]; then
  threads=(--threads "$MODEL_THREADS")
fi

failed=0
expect=""

# Run one model, optionally with constants changed
run_model() {
  local model="$1"
  shift
  local name
  name="$(basename "$model" .m)"
  local source="$model"
  if [ "$#" -gt 0 ]; then
    local setting
    for setting in "$@"; do
      name="$name.${setting/=/-}"
    done
    source="$build/$name.m"
    cp "$model" "$source"
    for setting in "$@"; do
      local constant="${setting%%=*}"
      local value="${setting#*=}"
      local pattern="^([[:space:]]*$constant[[:space:]]*:[[:space:]]*)[^;]*;"
      if [ "$(grep -cE "$pattern" "$source")" -ne 1 ]; then
        echo "== $name"
        echo "   FAIL: no constant $constant in $(basename "$model")"
        failed=1
        return
      fi
      sed -i -E "s/$pattern/\1$value;/" "$source"
    done
  fi
  local log="$build/$name.log"
  echo "== $name"

  # Generate and compile the verifier
  echo "   generating verifier"
  if ! rumur "${threads[@]}" --output "$build/$name.c" "$source" > "$build/$name.rumur.log" 2>&1; then
    cat "$build/$name.rumur.log"
    echo "   FAIL: rumur rejected the model"
    failed=1
    return
  fi
  echo "   compiling"
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    cat "$build/$name.cc.log"
    echo "   FAIL: verifier does not compile"
    failed=1
    return
  fi

  # Run it, showing a progress line every so often
  echo "   checking (limit ${limit} s)"
  local start
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1 &
  local pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    sleep 15
    if kill -0 "$pid" 2> /dev/null; then
      local progress
      progress="$(grep -oE '[0-9]+ (states explored in [0-9]+s|further liveness constraints)' "$log" | tail -n 1)"
      echo "   $(($(date +%s) - start)) s: ${progress:-starting}"
    fi
  done
  wait "$pid"
  local status=$?
  local elapsed=$(($(date +%s) - start))
  local states
  states="$(grep -E '^[[:space:]]*[0-9]+ states' "$log" | tail -n 1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//')"

  # Judge the result, listing the rules of a counterexample
  local found
  found="$(grep -m 1 -E '^[[:space:]]*(invariant .* failed|liveness property .* violated|deadlock|Assertion failed)' "$log" | sed 's/^[[:space:]]*//')"
  if [ "$status" -eq 124 ]; then
    echo "   FAIL: timed out after ${limit} s"
    failed=1
  elif [ -n "$expect" ]; then
    if grep -q 'No error found' "$log"; then
      echo "   FAIL: no error found, expected \"$expect\", ${states:-state count missing}"
      failed=1
    elif [ -n "$found" ] && [[ "$found" == *"$expect"* ]]; then
      echo "   $found"
      grep -E '^Rule ' "$log" | sed -e 's/^Rule /     /' -e 's/ fired\.$//'
      echo "   PASS: expected error found, ${states:-state count missing}, ${elapsed} s"
    else
      echo "   ${found:-no error line}"
      echo "   FAIL: exit status $status, expected \"$expect\", trace in $log"
      failed=1
    fi
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "   ${found:-no error line}"
    grep -E '^Rule ' "$log" | sed -e 's/^Rule /     /' -e 's/ fired\.$//'
    echo "   FAIL: exit status $status, ${states:-state count missing}, trace in $log"
    failed=1
  else
    echo "   PASS: ${states:-state count missing}, ${elapsed} s"
  fi
}

# Run one model with constants changed, or every model and the extra runs
if [ "$#" -gt 0 ]; then
  model="$here/$1.m"
  shift
  if [ ! -e "$model" ]; then
    echo "run_models: no model $model" >&2
    exit 1
  fi
  run_model "$model" "$@"
else
  models=("$here"/*.m)
  if [ ! -e "${models[0]}" ]; then
    echo "run_models: no models in $here" >&2
    exit 1
  fi
  for model in "${models[@]}"; do
    run_model "$model"
  done
  for run in "${extra_runs[@]}"; do
    read -r -a words <<< "$run"
    run_model "$here/${words[0]}.m" "${words[@]:1}"
  done
  for run in "${fault_runs[@]}"; do
    expect="${run%%|*}"
    read -r -a words <<< "${run#*|}"
    run_model "$here/${words[0]}.m" "${words[@]:1}"
  done
  expect=""
fi

if [ "$failed" -ne 0 ]; then
  echo "run_models: FAILED"
  exit 1
fi
echo "run_models: all models passed"
