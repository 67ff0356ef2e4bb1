#!/bin/sh
# Release arbiter unit test
set -e
build=${1:-build/unit/rel_arb}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-4}
mkdir -p "$build"
echo "rel_arb: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_awc.vlt" -I"$root/rtl/include" -CFLAGS "-I$root/dv/model" \
  "$root/rtl/bza_rel_arb.v" "$root/rtl/bza_reg_slice.v" \
  "$root/rtl/checkers/bza_rel_arb_chk.sv" "$root/rtl/checkers/bza_reg_slice_chk.sv" \
  --top-module bza_rel_arb "$here/rel_arb_tb.cpp" -o rel_arb_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
status=0
for seed in 1 2 3; do
  echo "rel_arb: seed $seed"
  "$build/obj/rel_arb_tb" $seed 20000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
