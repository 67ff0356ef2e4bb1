#!/bin/sh
# Bzura-RR job table, sequencer and history unit test
build=${1:-build/unit/rr_seq}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-2}
mkdir -p "$build"
echo "rr_seq: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_rr.vlt" -I"$root/rtl/include" -CFLAGS "-O2 -I$root/dv/model" \
  "$root/rtl/bza_reg_slice.v" "$root/rtl/checkers/bza_reg_slice_chk.sv" \
  "$root/rtl/bza_rr_job.v" "$root/rtl/checkers/bza_rr_job_chk.sv" \
  "$root/rtl/bza_rr_hist.v" "$root/rtl/checkers/bza_rr_hist_chk.sv" \
  "$root/rtl/bza_rr_seq.v" "$root/rtl/checkers/bza_rr_seq_chk.sv" \
  "$here/bza_rr_seq_unit.v" --top-module bza_rr_seq_unit "$here/rr_seq_tb.cpp" -o rr_seq_tb \
  >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; echo "rr_seq: build FAILED"; echo "0 passed, 1 failed"; exit 1; }
passed=0
failed=0
for seed in 1 2 3 4; do
  echo "rr_seq: seed $seed"
  if "$build/obj/rr_seq_tb" $seed 200000 +verilator+rand+reset+2 +verilator+seed+$seed; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
