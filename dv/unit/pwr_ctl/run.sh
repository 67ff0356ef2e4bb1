#!/bin/sh
# Power input stage unit test
set -e
build=${1:-build/unit/pwr_ctl}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-4}
mkdir -p "$build"
echo "pwr_ctl: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_awc.vlt" -I"$root/rtl/include" -CFLAGS "-I$root/dv/model" \
  "$root/rtl/bza_pwr_ctl.v" "$root/rtl/bza_sync.v" "$root/rtl/checkers/bza_pwr_ctl_chk.sv" \
  --top-module bza_pwr_ctl "$here/pwr_ctl_tb.cpp" -o pwr_ctl_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
status=0
for seed in 1 2 3; do
  echo "pwr_ctl: seed $seed"
  "$build/obj/pwr_ctl_tb" $seed 60 +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
