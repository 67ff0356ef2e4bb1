#!/bin/sh
# L2P reader unit test
set -e
build=${1:-build/unit/l2p_read}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-4}
mkdir -p "$build"
echo "l2p_read: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_awc.vlt" -I"$root/rtl/include" -CFLAGS "-I$root/dv/model" \
  "$root/rtl/bza_l2p_read.v" "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" "$root/rtl/checkers/bza_l2p_read_chk.sv" \
  --top-module bza_l2p_read "$here/l2p_read_tb.cpp" -o l2p_read_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
status=0
for seed in 1 2 3; do
  echo "l2p_read: seed $seed"
  "$build/obj/l2p_read_tb" $seed 24000 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
