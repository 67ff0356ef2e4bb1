#!/bin/sh
# Summary scanner unit test
set -e
build=${1:-build/unit/gc_scan}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
echo "gc_scan: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_gc.vlt" -I"$root/rtl/include" -CFLAGS "-O2 -I$root/dv/model" \
  "$here/bza_gc_scan_bench.v" "$root/rtl/bza_gc_scan.v" "$root/rtl/bza_gc_axi_rd.v" \
  "$root/rtl/bza_gc_out_stage.v" "$root/rtl/checkers/bza_gc_out_stage_chk.sv" \
  "$root/rtl/bza_fifo.v" "$root/rtl/bza_reg_slice.v" "$root/rtl/bza_ram_1r1w.v" \
  "$root/rtl/checkers/bza_gc_scan_chk.sv" "$root/rtl/checkers/bza_gc_axi_rd_chk.sv" \
  "$root/rtl/checkers/bza_reg_slice_chk.sv" \
  --top-module bza_gc_scan_bench "$here/gc_scan_tb.cpp" -o gc_scan_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
status=0
for seed in 1 2 3; do
  extra=""
  [ "$seed" = 1 ] && extra=big
  echo "gc_scan: seed $seed"
  "$build/obj/gc_scan_tb" $seed 400000 $extra +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
