#!/bin/sh
# Completion arbiter unit test
set -e
build=${1:-build/unit/cpl_arb}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-4}
mkdir -p "$build"
echo "cpl_arb: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_awc.vlt" -I"$root/rtl/include" -CFLAGS "-I$root/dv/model" \
  "$root/rtl/bza_cpl_arb.v" "$root/rtl/bza_reg_slice.v" \
  "$root/rtl/checkers/bza_cpl_arb_chk.sv" "$root/rtl/checkers/bza_reg_slice_chk.sv" \
  --top-module bza_cpl_arb "$here/cpl_arb_tb.cpp" -o cpl_arb_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
status=0
for seed in 1 2 3; do
  echo "cpl_arb: seed $seed"
  "$build/obj/cpl_arb_tb" $seed 30000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
