#!/bin/sh
# Victim and erase control unit test
set -e
build=${1:-build/unit/gc_erase}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
status=0

# Build one size with its checker bound
build_size() {
  size=$1
  echo "gc_erase: building SBS=$size with $verilate"
  $verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
    -Wno-fatal --Mdir "$build/sbs$size" -j "$jobs" -GSBS="$size" \
    "$root/rtl/lint/bza_gc.vlt" -I"$root/rtl/include" \
    -CFLAGS "-O2 -I$root/dv/model -DSBS=$size" \
    "$root/rtl/bza_gc_erase.v" "$root/rtl/bza_gc_erase_seq.v" "$root/rtl/bza_gc_erase_slot.v" \
    "$root/rtl/bza_gc_erase_head.v" "$root/rtl/bza_gc_erase_free.v" \
    "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" "$root/rtl/checkers/bza_gc_erase_chk.sv" \
    --top-module bza_gc_erase "$here/gc_erase_tb.cpp" -o gc_erase_tb >"$build/sbs$size.log" 2>&1 ||
    { cat "$build/sbs$size.log"; exit 1; }
}

build_size 16
for seed in 1 2 3 4; do
  echo "gc_erase: SBS=16 seed $seed"
  "$build/sbs16/gc_erase_tb" $seed 300000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done

build_size 4096
for seed in 5 6; do
  echo "gc_erase: SBS=4096 seed $seed"
  "$build/sbs4096/gc_erase_tb" $seed 200000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
