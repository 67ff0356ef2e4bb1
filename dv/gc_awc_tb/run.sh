#!/usr/bin/env bash
# Build the collector with a Bzura-AWC shard and run its test list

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
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1800}
list=${TEST_LIST:-$root/dv/tests/cases/gc_awc_tests.txt}

# Select the tests
mapfile -t cases < <(grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk -v f="$filter" '$1 ~ f')
if [ ${#cases[@]} -eq 0 ]; then
  echo "no test matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

# Merge the two file lists, which share the common modules
for f in rtl/bza_awc.f rtl/bza_gc.f; do
  if [ ! -f "$root/$f" ]; then
    echo "$f is missing"
    echo "0 passed, ${#cases[@]} failed"
    exit 1
  fi
done
cat "$root/rtl/bza_awc.f" "$root/rtl/bza_gc.f" | awk 'NF && !seen[$0]++' > "$build/design.f"
find "$root/rtl/checkers" -name '*.sv' ! -name 'bza_rr_*' | sort > "$build/checkers.f"
echo "design files: $(grep -c '\.v$' "$build/design.f"), checkers: $(wc -l < "$build/checkers.f")"

options=(--cc --exe --build -j "$jobs" --assert --x-initial unique --x-assign unique -O2
  -Wno-fatal -Wno-lint -Wno-style --top-module bza_gc_awc_tb --Mdir "$build/obj"
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" -CFLAGS "-I$root/dv/gc_awc_tb" -CFLAGS "-I$root/dv/model")
if [ "${COVERAGE:-0}" = 1 ]; then
  options+=(--coverage-line --coverage-user)
  mkdir -p "$build/coverage"
fi
sources=(-f "$build/design.f" -f "$build/checkers.f" dv/gc_awc_tb/bza_gc_awc_tb.v
  "$root"/dv/gc_awc_tb/*.cpp "$root"/dv/model/ref_model.cpp)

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
binary="$build/obj/Vbza_gc_awc_tb"
mkdir -p "$build/logs"
rm -f "$build"/logs/*.result
run_one() {
  local index=$1 name=$2 seed=$3
  shift 3
  local log="$build/logs/${index}_${name}_${seed}.log"
  local extra=()
  if [ "${COVERAGE:-0}" = 1 ]; then
    extra=("+coverage_file=$build/coverage/${index}_${name}_${seed}.dat")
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
  grep -E 'collected [0-9]+ superblocks|^\[.*host: |host reads|allocator empty for' "$log" | sed 's/^/    /'
}

# Run the tests in parallel
echo "running ${#cases[@]} tests, $jobs at a time"
index=0
for line in "${cases[@]}"; do
  index=$((index + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_one "$(printf '%02d' $index)" $line &
done
wait

passed=$(cat "$build"/logs/*.result 2>/dev/null | grep -c '^PASS')
failed=$(( ${#cases[@]} - passed ))
if [ "$failed" -eq 0 ]; then
  echo "RESULT PASS"
else
  echo "RESULT FAIL"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
