#!/bin/sh
# Collector mover unit test
set -e
build=${1:-build/unit/gc_move}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
status=0

# Build one table size with its checker bound
build_size() {
  size=$1
  echo "gc_move: building INFLIGHT=$size with $verilate"
  $verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
    -Wno-fatal --Mdir "$build/inflight$size" -j "$jobs" -GINFLIGHT="$size" \
    "$root/rtl/lint/bza_gc.vlt" -I"$root/rtl/include" \
    -CFLAGS "-O2 -I$root/dv/model -DINFLIGHT=$size" \
    "$root/rtl/bza_gc_move.v" "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" \
    "$root/rtl/bza_gc_out_stage.v" "$root/rtl/checkers/bza_gc_out_stage_chk.sv" \
    "$root/rtl/checkers/bza_gc_move_chk.sv" \
    --top-module bza_gc_move "$here/gc_move_tb.cpp" -o gc_move_tb >"$build/inflight$size.log" 2>&1 ||
    { cat "$build/inflight$size.log"; exit 1; }
}

build_size 256
echo "gc_move: INFLIGHT=256 strays"
"$build/inflight256/gc_move_tb" 1 0 strays +verilator+rand+reset+2 +verilator+seed+1 || status=1
echo "gc_move: INFLIGHT=256 rate"
"$build/inflight256/gc_move_tb" 1 40000 rate +verilator+rand+reset+2 +verilator+seed+1 || status=1
for seed in 1 2 3; do
  echo "gc_move: INFLIGHT=256 seed $seed"
  "$build/inflight256/gc_move_tb" $seed 200000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done

build_size 8
echo "gc_move: INFLIGHT=8 strays"
"$build/inflight8/gc_move_tb" 1 0 strays +verilator+rand+reset+2 +verilator+seed+1 || status=1
for seed in 4 5 6; do
  echo "gc_move: INFLIGHT=8 seed $seed"
  "$build/inflight8/gc_move_tb" $seed 200000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
