#!/bin/sh
# CSR block unit test
set -e
build=${1:-build/unit/csr}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-4}
mkdir -p "$build"
echo "csr: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_awc.vlt" -I"$root/rtl/include" -CFLAGS "-I$root/dv/model -I$root/sw" \
  "$root/rtl/bza_csr.v" "$root/rtl/bza_csr_errlog.v" "$root/rtl/bza_fifo.v" "$root/rtl/checkers/bza_csr_chk.sv" \
  --top-module bza_csr "$here/csr_tb.cpp" -o csr_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
status=0
for seed in 1 2 3; do
  echo "csr: seed $seed"
  "$build/obj/csr_tb" $seed +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
