#!/usr/bin/env bash
# Prove a mutant equivalent to the original RTL with eqy
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
id=${1:?usage: prove.sh MUTANT_ID}
table="$root/dv/mutants/mutants.tsv"
config="$root/dv/mutants/eqy/$id.eqy"
build_root=${BUILD_DIR:-build}
case "$build_root" in
  /*) ;;
  *) build_root="$root/$build_root" ;;
esac
work="$build_root/eqy/$id"

if [ ! -f "$config" ]; then
  echo "prove: no proof script for $id"
  exit 2
fi
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "prove: $id is not in the table"
  exit 2
fi
file=$(echo "$row" | cut -f3)
line=$(echo "$row" | cut -f4)
old=$(echo "$row" | cut -f7)
new=$(echo "$row" | cut -f8)

# Build the mutated copy next to a link to the original
echo "prove: $id $file:$line"
rm -rf "$work"
mkdir -p "$work/mutant"
ln -s "$root/rtl" "$work/rtl"
cp -r "$root/rtl" "$work/mutant/rtl"
if [ "$(sed -n "${line}p" "$work/mutant/$file")" != "$old" ]; then
  echo "prove: $id line gone"
  exit 2
fi
NEW_TEXT=$new awk -v target="$line" 'NR == target { print ENVIRON["NEW_TEXT"]; next } { print }' \
  "$work/mutant/$file" >"$work/mutated.sv"
mv "$work/mutated.sv" "$work/mutant/$file"

# Run the proof; eqy exits non-zero unless every partition is proved equivalent
cp "$config" "$work/$id.eqy"
if (cd "$work" && TMPDIR=/tmp eqy -f "$id.eqy" >"$work/eqy.log" 2>&1); then
  echo "prove: $id equivalent"
  exit 0
fi
tail -20 "$work/eqy.log"
echo "prove: $id NOT proved equivalent"
exit 1
