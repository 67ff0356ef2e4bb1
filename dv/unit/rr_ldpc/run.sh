#!/bin/sh
# LDPC decoder unit test
build=${1:-build/unit/rr_ldpc}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
jobs=${JOBS:-2}
verilate=${VERILATE:-verilator}
mkdir -p "$build"
build=$(cd "$build" && pwd)
passed=0
failed=0

# Build the decoder with its checker bound, against the code tables in $2
# The generated model is compiled at -O1, because at the default level its 64
# lanes take many minutes to compile and the cases run only a few seconds.
build_model() {
  name=$1
  tables=$2
  echo "rr_ldpc: building the $name model"
  $verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
    -Wno-fatal --public-flat-rw --Mdir "$build/$name" -j "$jobs" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
    "$root/rtl/lint/bza_rr.vlt" -I"$tables" -I"$root/rtl/include" \
    -CFLAGS "-O2 -I$tables -I$root/dv/rr_model" \
    "$root/rtl/bza_ram_1r1w.v" "$root/rtl/bza_rr_ldpc_rot.v" "$root/rtl/bza_rr_ldpc_lane.v" \
    "$root/rtl/bza_rr_ldpc_lanes.v" \
    "$root/rtl/bza_rr_ldpc_core.v" "$root/rtl/bza_rr_ldpc_mem.v" "$root/rtl/bza_rr_ldpc_sched.v" \
    "$root/rtl/bza_rr_ldpc.v" "$root/rtl/checkers/bza_rr_ldpc_chk.sv" \
    --top-module bza_rr_ldpc "$here/ldpc_tb.cpp" "$root/dv/rr_model/ldpc_ref.cpp" \
    -o ldpc_tb >"$build/$name.log" 2>&1 && return 0
  cat "$build/$name.log"
  echo "rr_ldpc: the $name model does not build"
  failed=$((failed + 1))
  return 1
}

# Run one case
run_case() {
  model=$1
  name=$2
  shift 2
  echo "rr_ldpc: $name"
  if [ ! -x "$build/$model/ldpc_tb" ]; then
    echo "rr_ldpc: $name has no model to run"
    failed=$((failed + 1))
  elif "$build/$model/ldpc_tb" "$@"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

# Generate a code whose layers leave their middle in random order
# The block's order never stalls a read, so this code is the one that drives
# the read-after-write stall.
mkdir -p "$build/shuffled_tables"
python3 "$root/dv/code/gen_code.py" --shuffle --seed 6 --out "$build/shuffled_tables" ||
  { echo "rr_ldpc: the shuffled code was not generated"; failed=$((failed + 1)); }

# Build both models side by side
build_model block "$root/dv/rr_model" > "$build/block.out" 2>&1 &
block_pid=$!
build_model shuffled "$build/shuffled_tables" > "$build/shuffled.out" 2>&1 &
shuffled_pid=$!
wait $block_pid || failed=$((failed + 1))
wait $shuffled_pid || failed=$((failed + 1))
cat "$build/block.out" "$build/shuffled.out"

run_case block "clean words, seed 1" clean 1 20 +verilator+rand+reset+2 +verilator+seed+1
run_case block "hard reads, seed 2" hard 2 120 +verilator+rand+reset+2 +verilator+seed+2
run_case block "soft reads, seed 3" soft 3 80 +verilator+rand+reset+2 +verilator+seed+3
run_case block "failing words, seed 4" heavy 4 40 +verilator+rand+reset+2 +verilator+seed+4
run_case block "mixed, seed 5" mixed 5 150 +verilator+rand+reset+2 +verilator+seed+5
run_case block "mixed with resets, seed 6" mixed reset 6 80 +verilator+rand+reset+2 +verilator+seed+6
run_case block "stored words that flip bits with no unsatisfied check, seed 8" \
  "cases=$root/dv/tests/cases/rr_ldpc_flips.txt" 8 12 +verilator+rand+reset+2 +verilator+seed+8
run_case shuffled "read-after-write stalls, seed 7" mixed hazard 7 60 +verilator+rand+reset+2 +verilator+seed+7

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
