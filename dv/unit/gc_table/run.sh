#!/bin/sh
# Valid-count table unit test
set -e
build=${1:-build/unit/gc_table}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
status=0

# Build one table size with its checker bound
build_size() {
  size=$1
  echo "gc_table: building SBS=$size with $verilate"
  $verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
    --public-flat-rw -Wno-fatal --Mdir "$build/sbs$size" -j "$jobs" -GSBS="$size" \
    "$root/rtl/lint/bza_gc.vlt" -I"$root/rtl/include" \
    -CFLAGS "-O2 -I$root/dv/model -DSBS=$size" \
    "$root/rtl/bza_gc_table.v" "$root/rtl/bza_gc_table_arb.v" "$root/rtl/bza_gc_table_errq.v" \
    "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" "$root/rtl/checkers/bza_gc_table_chk.sv" \
    --top-module bza_gc_table "$here/gc_table_tb.cpp" -o gc_table_tb >"$build/sbs$size.log" 2>&1 ||
    { cat "$build/sbs$size.log"; exit 1; }
}

build_size 4096
for seed in 1 2 3; do
  echo "gc_table: SBS=4096 seed $seed"
  "$build/sbs4096/gc_table_tb" $seed 200000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done

build_size 16
for seed in 4 5; do
  echo "gc_table: SBS=16 seed $seed"
  "$build/sbs16/gc_table_tb" $seed 100000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
