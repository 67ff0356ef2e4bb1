#!/bin/sh
# Bzura-RR CSR block unit test
build=${1:-build/unit/rr_csr}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
echo "rr_csr: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_rr.vlt" -I"$root/rtl/include" -CFLAGS "-O2 -I$root/dv/model -I$root/sw" \
  "$root/rtl/bza_rr_csr.v" "$root/rtl/bza_rr_csr_tables.v" "$root/rtl/bza_rr_csr_errlog.v" \
  "$root/rtl/bza_rr_csr_counters.v" "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" \
  "$root/rtl/checkers/bza_rr_csr_chk.sv" \
  --top-module bza_rr_csr "$here/rr_csr_tb.cpp" "$here/rr_csr_model.cpp" -o rr_csr_tb \
  >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; echo "rr_csr: build FAILED"; echo "0 passed, 1 failed"; exit 1; }
passed=0
failed=0
for seed in 1 2 3 4; do
  echo "rr_csr: seed $seed"
  if "$build/obj/rr_csr_tb" $seed 500000 +verilator+rand+reset+2 +verilator+seed+$seed; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
