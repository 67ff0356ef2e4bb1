#!/bin/bash
# Formal proofs
#
# Usage: dv/formal/run.sh [BUILD_DIR]
# Runs every SymbiYosys setup in this folder. A proof that fails, is cut off
# or ends undecided fails the run.

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$root/build/formal}
mkdir -p "$build"

if ! command -v sby > /dev/null; then
  echo "FAIL: sby not found"
  exit 1
fi

passed=0
failed=0

for setup in "$root"/dv/formal/*.sby; do
  name=$(basename "$setup" .sby)
  echo "formal $name: running"
  if (cd "$root/dv/formal" && timeout 1200 sby -f -d "$build/$name" "$setup") > "$build/$name.log" 2>&1 \
    && grep -q 'DONE (PASS' "$build/$name.log"; then
    echo "PASS: $name: $(grep -m1 -E '^depth|mode' "$setup" | tr -d '\n') $(grep -E '^depth' "$setup")"
    passed=$((passed + 1))
  else
    echo "FAIL: $name, see $build/$name.log"
    grep -E 'summary:|DONE' "$build/$name.log" | tail -n 4
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$passed" -gt 0 ] && [ "$failed" -eq 0 ]
