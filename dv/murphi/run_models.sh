#!/usr/bin/env bash
# Model-check every Murphi model in this folder with rumur.
set -u

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$here/../.." && pwd)"
build="$root/build/murphi"
limit=300

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_models: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$build"

failed=0
models=("$here"/*.m)
if [ ! -e "${models[0]}" ]; then
  echo "run_models: no models in $here" >&2
  exit 1
fi

for model in "${models[@]}"; do
  name="$(basename "$model" .m)"
  log="$build/$name.log"
  echo "== $name"

  # Generate and compile the verifier
  echo "   generating verifier"
  if ! rumur --output "$build/$name.c" "$model" > "$build/$name.rumur.log" 2>&1; then
    cat "$build/$name.rumur.log"
    echo "   FAIL: rumur rejected the model"
    failed=1
    continue
  fi
  echo "   compiling"
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    cat "$build/$name.cc.log"
    echo "   FAIL: verifier does not compile"
    failed=1
    continue
  fi

  # Run it, showing a progress line every so often
  echo "   checking (limit ${limit} s)"
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    sleep 15
    if kill -0 "$pid" 2> /dev/null; then
      progress="$(grep -oE '[0-9]+ (states explored in [0-9]+s|further liveness constraints)' "$log" | tail -n 1)"
      echo "   $(($(date +%s) - start)) s: ${progress:-starting}"
    fi
  done
  wait "$pid"
  status=$?
  elapsed=$(($(date +%s) - start))
  states="$(grep -E '^[[:space:]]*[0-9]+ states' "$log" | tail -n 1 | sed -e 's/^[[:space:]]*//' -e 's/\.$//')"

  # Judge the result
  if [ "$status" -eq 124 ]; then
    echo "   FAIL: timed out after ${limit} s"
    failed=1
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    grep -A 3 'error trace for' "$log" | sed 's/^/   /'
    echo "   FAIL: exit status $status, trace in $log"
    failed=1
  else
    echo "   PASS: ${states:-state count missing}, ${elapsed} s"
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "run_models: FAILED"
  exit 1
fi
echo "run_models: all models passed"
