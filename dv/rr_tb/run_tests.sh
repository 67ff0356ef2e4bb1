#!/usr/bin/env bash
# Build the read-recovery testbench and run its test list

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
list=${TEST_LIST:-$root/dv/tests/cases/rr_tests.txt}
rtl_list=${RTL_LIST:-rtl/bza_rr.f}

# Select the tests
mapfile -t cases < <(grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk -v f="$filter" '$1 ~ f')
if [ ${#cases[@]} -eq 0 ]; then
  echo "no test matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

# List the block's checkers and those of the shared modules
: > "$build/checkers.f"
for module in bza_ram_1r1w bza_ram_1rw bza_fifo bza_reg_slice; do
  [ -f "$root/rtl/checkers/${module}_chk.sv" ] && echo "$root/rtl/checkers/${module}_chk.sv" >> "$build/checkers.f"
done
find "$root/rtl/checkers" -name 'bza_rr_*_chk.sv' 2>/dev/null | sort >> "$build/checkers.f"
echo "checkers: $(wc -l < "$build/checkers.f")"

if [ ! -f "$root/$rtl_list" ]; then
  echo "$rtl_list is missing"
  echo "0 passed, ${#cases[@]} failed"
  exit 1
fi

options=(--cc --exe --build -j "$jobs" --assert --x-initial unique --x-assign unique -O2
  -Wno-fatal -Wno-lint -Wno-style --top-module bza_rr_top --Mdir "$build/obj"
  -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O1" -CFLAGS "-I$root/dv/rr_tb"
  -CFLAGS "-I$root/dv/rr_model")
if [ "${COVERAGE:-0}" = 1 ]; then
  options+=(--coverage-line --coverage-user)
  mkdir -p "$build/coverage"
fi
sources=(-f "$rtl_list" -f "$build/checkers.f" "$root"/dv/rr_tb/*.cpp "$root"/dv/rr_model/ldpc_ref.cpp
  "$root"/dv/rr_model/rr_ref_model.cpp)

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
# Each list line gets its own log, numbered by its place in the selection,
# because two lines can share a test and a seed.
binary="$build/obj/Vbza_rr_top"
mkdir -p "$build/logs"
rm -f "$build"/logs/*.result "$build"/logs/*.log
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
    echo "PASS $name seed=$seed $* (${took} s)" | tee "$log.result"
  else
    echo "FAIL $name seed=$seed $* (${took} s, exit $code) $log" | tee "$log.result"
    grep -m 3 '^FAIL' "$log" | sed 's/^/    /'
  fi
  grep '^TARGET' "$log" | sed 's/^/    /'
}

# Run the tests in parallel
echo "running ${#cases[@]} tests, $jobs at a time"
index=0
for line in "${cases[@]}"; do
  index=$((index + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_one "$(printf '%03d' $index)" $line &
done
wait

passed=$(cat "$build"/logs/*.result 2>/dev/null | grep -c '^PASS')
failed=$(( ${#cases[@]} - passed ))

# Sum the cover points over the run; the whole list must reach every one
points=$(grep -v '^\s*#' "$root/dv/rr_tb/cover_points.txt" | grep -v '^\s*$')
missed=0
for point in $points; do
  hits=$(cat "$build"/logs/*.log 2>/dev/null | awk -v p="$point" '$1 == "COVER" && $2 == p { n += $3 } END { print n + 0 }')
  if [ "$hits" -eq 0 ]; then
    missed=$((missed + 1))
    echo "cover point $point not reached"
  fi
done
echo "cover points: $(( $(echo "$points" | wc -l) - missed )) of $(echo "$points" | wc -l) reached"
if [ "$filter" = "." ] && [ -z "${TEST_LIST:-}" ] && [ $missed -gt 0 ]; then
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
