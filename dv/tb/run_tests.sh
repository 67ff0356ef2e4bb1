#!/usr/bin/env bash
# Build the top-level testbench and run the test list

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [TEST_FILTER]" >&2
  exit 2
fi
mkdir -p "$1"
build=$(cd "$1" && pwd)
filter=${2:-.}
verilate=${VERILATE:-verilator}
jobs=${JOBS:-8}
limit=${TEST_TIMEOUT:-900}
lists=("$root"/dv/tests/cases/tests*.txt)

# Select the tests
exclude=${TEST_EXCLUDE:-}
mapfile -t cases < <(cat "${lists[@]}" | grep -v '^\s*#' | grep -v '^\s*$' |
  awk -v f="$filter" -v x="$exclude" '$1 ~ f && (x == "" || $1 !~ x)')
if [ ${#cases[@]} -eq 0 ]; then
  echo "no test matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

# List the bound checkers of this block, or take a given list
if [ -n "${CHECKERS:-}" ]; then
  cp "$CHECKERS" "$build/checkers.f"
else
  find "$root/rtl/checkers" -name '*.sv' ! -name 'bza_gc_*' ! -name 'bza_rr_*' 2>/dev/null | sort > "$build/checkers.f"
fi
echo "checkers: $(wc -l < "$build/checkers.f")"

options=(--cc --exe --build -j "$jobs" --assert --x-initial unique --x-assign unique -O2
  -Wno-fatal -Wno-lint -Wno-style --top-module bza_awc_top --Mdir "$build/obj"
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" -CFLAGS "-I$root/dv/tb" -CFLAGS "-I$root/dv/model" -CFLAGS "-I$root/sw")
if [ "${COVERAGE:-0}" = 1 ]; then
  options+=(--coverage-line --coverage-user)
  mkdir -p "$build/coverage"
fi
sources=(-f rtl/bza_awc.f -y rtl -f "$build/checkers.f"
  "$root"/dv/tb/*.cpp "$root"/dv/model/*.cpp)

# Build the design with the harness
echo "building with $verilate in $build"
start=$(date +%s)
if ! (cd "$root" && $verilate "${options[@]}" "${sources[@]}") > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "build failed, see $build/build.log"
  echo "0 passed, ${#cases[@]} failed"
  exit 1
fi
echo "built in $(( $(date +%s) - start )) s"

# Run one test and print its result
binary="$build/obj/Vbza_awc_top"
mkdir -p "$build/logs"
rm -f "$build"/logs/*.result
run_one() {
  local name=$1 seed=$2
  shift 2
  local log="$build/logs/${name}_${seed}.log"
  local extra=()
  if [ "${COVERAGE:-0}" = 1 ]; then
    extra=("+coverage_file=$build/coverage/${name}_${seed}.dat")
  fi
  local began=$(date +%s)
  timeout "$limit" "$binary" "+test=$name" "+seed=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    "${extra[@]}" "$@" > "$log" 2>&1
  local code=$?
  local took=$(( $(date +%s) - began ))
  if [ $code -eq 0 ] && grep -q '^RESULT PASS' "$log"; then
    echo "PASS $name seed=$seed (${took} s)" | tee "$log.result"
  else
    echo "FAIL $name seed=$seed (${took} s, exit $code) $log" | tee "$log.result"
    grep -m 3 '^FAIL' "$log" | sed 's/^/    /'
  fi
  grep '^TARGET' "$log" | sed 's/^/    /'
}

# Run the tests in parallel
echo "running ${#cases[@]} tests, $jobs at a time"
for line in "${cases[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_one $line &
done
wait

passed=$(cat "$build"/logs/*.result 2>/dev/null | grep -c '^PASS')
failed=$(( ${#cases[@]} - passed ))
if [ "${COVERAGE:-0}" = 1 ]; then
  echo "coverage data in $build/coverage"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
