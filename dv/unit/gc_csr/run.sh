#!/bin/sh
# Collector CSR block unit test
set -e
build=${1:-build/unit/gc_csr}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
echo "gc_csr: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_gc.vlt" -I"$root/rtl/include" -CFLAGS "-I$root/dv/model -I$root/sw" \
  "$root/rtl/bza_gc_csr.v" "$root/rtl/bza_gc_csr_errlog.v" "$root/rtl/bza_gc_csr_power.v" \
  "$root/rtl/bza_gc_csr_counters.v" "$root/rtl/bza_gc_csr_table.v" \
  "$root/rtl/bza_fifo.v" "$root/rtl/bza_sync.v" "$root/rtl/bza_ram_1r1w.v" \
  "$root/rtl/checkers/bza_gc_csr_chk.sv" \
  --top-module bza_gc_csr "$here/gc_csr_tb.cpp" "$here/gc_csr_model.cpp" -o gc_csr_tb \
  >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
status=0
for seed in 1 2 3 4; do
  echo "gc_csr: seed $seed"
  "$build/obj/gc_csr_tb" $seed 400000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
