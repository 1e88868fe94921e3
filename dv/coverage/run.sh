#!/usr/bin/env bash
# Merge the coverage data of make test and check it
#
# Usage: dv/coverage/run.sh TOP_BUILD... -- UNIT...
set -u
source "$(dirname "$0")/../lib.sh"
root=$au_root
out="$au_build/coverage"
tops=()
units=()
while [ $# -gt 0 ] && [ "$1" != -- ]; do
  tops+=("$1")
  shift
done
[ $# -gt 0 ] && shift
units=("$@")
rm -rf "$out"
mkdir -p "$out"
files=()
missing=0

# Take one data file per test that ran. A known failure may end before it
# writes its data, and is named.
for build in "${tops[@]}"; do
  folder="$au_build/top_$build"
  count=0
  for result in "$folder"/*.result; do
    [ -e "$result" ] || continue
    run=$(basename "${result%.result}")
    data="$folder/coverage/$run.dat"
    if [ -s "$data" ]; then
      files+=("$data")
      count=$((count + 1))
    elif [ "$(cat "$result")" = known ]; then
      echo "=== coverage: top_$build $run has no data, a known failure"
    else
      echo "=== coverage: top_$build $run has no data ($(cat "$result"))"
      missing=$((missing + 1))
    fi
  done
  echo "=== coverage: top_$build, $count data files"
  [ "$count" -gt 0 ] || missing=$((missing + 1))
done

# Take the data of every run of every unit bench configuration
for unit in "${units[@]}"; do
  folder="$au_build/$unit"
  count=0
  for result in "$folder"/*.result; do
    [ -e "$result" ] || continue
    name=$(basename "${result%.result}")
    found=0
    for data in "$folder/$name".run*.dat; do
      [ -s "$data" ] || continue
      files+=("$data")
      found=$((found + 1))
    done
    if [ "$found" -eq 0 ]; then
      echo "=== coverage: $unit $name has no data ($(cat "$result"))"
      missing=$((missing + 1))
    fi
    count=$((count + found))
  done
  echo "=== coverage: $unit, $count data files"
  [ "$count" -gt 0 ] || missing=$((missing + 1))
done

# Merge, then print the figures and check the cover points
echo "=== coverage: merging ${#files[@]} data files"
if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "coverage: 0 passed, 1 failed (merge failed)"
  exit 1
fi
python3 "$root/dv/coverage/report.py" "$out/merged.dat" --root "$(dirname "$au_rtl")" \
  --exclusions "$root/dv/coverage/exclusions.txt" --known "$root/dv/coverage/known_misses.txt" \
  --missed "$out/missed.txt" \
  --covers dv/cover/au_cover.sv --runs-without-data "$missing"
