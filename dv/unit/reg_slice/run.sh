#!/bin/sh
# Register slice unit test
set -e
build=${1:-build/unit/reg_slice}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-4}
mkdir -p "$build"
status=0
for width in 1 8 45 64 145; do
  echo "reg_slice: building width $width with $verilate"
  $verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
    -Wno-fatal --Mdir "$build/w$width" -j "$jobs" -GWIDTH=$width \
    "$root/rtl/lint/bza_awc.vlt" -CFLAGS "-I$root/dv/model -DWIDTH=$width" \
    "$root/rtl/bza_reg_slice.v" "$root/rtl/checkers/bza_reg_slice_chk.sv" \
    --top-module bza_reg_slice "$here/reg_slice_tb.cpp" -o reg_slice_tb >"$build/w$width.log" 2>&1 ||
    { cat "$build/w$width.log"; exit 1; }
  for seed in 1 2; do
    echo "reg_slice: width $width seed $seed"
    "$build/w$width/reg_slice_tb" $seed 30000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
  done
done
exit $status
