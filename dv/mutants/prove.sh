#!/usr/bin/env bash
# Mutant equivalence proof
# Usage: prove.sh BUILD_DIR ID

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
if [ $# -ne 2 ]; then
  echo "usage: $0 BUILD_DIR ID" >&2
  exit 2
fi
id=$2
config="$here/$id.eqy"
[ -f "$config" ] || { echo "prove: $id has no proof script" >&2; exit 2; }

# Find the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$here/mutants.tsv")
[ -n "$row" ] || { echo "prove: no row $id in the table" >&2; exit 2; }
IFS=$'\t' read -r _ file line _ _ old new _ <<<"$row"

# Copy the RTL twice and dv once, then apply the mutant to the gate copy
# The wrappers that a proof reads are taken from dv and are never mutated.
mkdir -p "$1"
work="$(cd "$1" && pwd)/$id/eqy"
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"
cp -r "$root/rtl" "$work/gate"
cp -r "$root/dv" "$work/dv"
target="$work/gate/${file#rtl/}"
current=$(sed -n "${line}p" "$target" | sed -e 's|//.*||' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
if [ "$current" != "$old" ]; then
  echo "prove: $id line gone"
  exit 1
fi
NEW="$new" awk -v number="$line" \
  'NR == number { match($0, /^[ ]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next } { print }' \
  "$target" >"$target.new" && mv "$target.new" "$target"

# Run the proof
echo "prove: $id, $file line $line"
cd "$work" || exit 1
eqy -f -j "${JOBS:-$(nproc 2>/dev/null || echo 4)}" "$config" >eqy.log 2>&1
status=$?
tail -n 3 eqy.log
if [ $status -eq 0 ] && grep -q 'DONE (PASS' eqy.log; then
  echo "prove: $id is equivalent"
else
  echo "prove: $id was not proved equivalent, see $work/eqy.log"
  exit 1
fi
