#!/bin/sh
# Victim selector unit test
set -e
build=${1:-build/unit/gc_select}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
status=0
for size in 4096 64; do
  echo "gc_select: building SBS=$size with $verilate"
  $verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
    -Wno-fatal --Mdir "$build/sbs$size" -j "$jobs" -GSBS="$size" \
    "$root/rtl/lint/bza_gc.vlt" -I"$root/rtl/include" \
    -CFLAGS "-O2 -I$root/dv/model -DSBS=$size" \
    "$root/rtl/bza_gc_select.v" "$root/rtl/checkers/bza_gc_select_chk.sv" \
    --top-module bza_gc_select "$here/gc_select_tb.cpp" -o gc_select_tb >"$build/sbs$size.log" 2>&1 ||
    { cat "$build/sbs$size.log"; exit 1; }
  for seed in 1 2; do
    echo "gc_select: SBS=$size seed $seed"
    "$build/sbs$size/gc_select_tb" $seed 150000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
  done
done
exit $status
