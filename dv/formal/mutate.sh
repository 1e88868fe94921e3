#!/usr/bin/env bash
# Break one RTL line in a copy and check that a proof fails on it
#   bash dv/formal/mutate.sh PROOF FILE OLD NEW [DEPTH]
# With DEPTH, the proof runs as a bounded check of that depth, so that a
# k-induction proof answers with a counterexample rather than a failed
# induction step.
set -u

source "$(dirname "${BASH_SOURCE[0]}")/../lib.sh"

proof=$1
file=$2
old=$3
new=$4
depth=${5:-}
copy="$au_build/formal_mutants/$proof"
limit=${FORMAL_TIMEOUT:-240}

# Copy the RTL and the proofs, and change the line in the copy only
rm -rf "$copy"
mkdir -p "$copy"
cp -r "$au_root/rtl" "$au_root/dv" "$copy/"
count=$(grep -c -F -- "$old" "$copy/$file")
if [ "$count" -ne 1 ]; then
  echo "mutate $proof: '$old' occurs $count times in $file, not once"
  exit 2
fi
OLD="$old" NEW="$new" python3 -c '
import os, sys
path = sys.argv[1]
text = open(path).read()
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"], 1))
' "$copy/$file"
echo "mutate $proof: $file: '$old' -> '$new'"
if [ -n "$depth" ]; then
  sed -i -E "s/^mode prove/mode bmc/; s/^depth .*/depth $depth/" "$copy/dv/formal/$proof.sby"
  grep -q "^depth" "$copy/dv/formal/$proof.sby" || sed -i "s/^mode bmc/mode bmc\ndepth $depth/" "$copy/dv/formal/$proof.sby"
  sed -i -E "s/^abc pdr/smtbmc yices/" "$copy/dv/formal/$proof.sby"
  echo "mutate $proof: bounded check of depth $depth"
fi

# The proof must fail on the broken copy
cd "$copy" || exit 2
timeout --kill-after=10 "$limit" sby -f -d "$copy/run" "dv/formal/$proof.sby" >"$copy/sby.log" 2>&1
rc=$?
status=$(grep -E 'DONE \(' "$copy/sby.log" | sed -E 's/.*DONE \(([A-Z]+).*/\1/' | sort -u | tr '\n' ' ')
grep -E 'failed assertion' "$copy/sby.log" | head -3 | au_print
if [ "${status% }" = FAIL ]; then
  echo "mutate $proof: caught (status FAIL, exit $rc)"
  exit 0
fi
echo "mutate $proof: not caught (status ${status:-none}, exit $rc)"
exit 1
