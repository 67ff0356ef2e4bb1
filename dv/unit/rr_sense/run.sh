#!/bin/sh
# Sense buffer and decoder loader unit test
set -e
build=${1:-build/unit/rr_sense}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
jobs=${JOBS:-2}
verilate=${VERILATE:-verilator}
mkdir -p "$build"

echo "rr_sense: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" \
  "$root/rtl/lint/bza_rr.vlt" -I"$root/rtl/include" -CFLAGS "-O2 -I$root/dv/model" \
  "$root/rtl/bza_rr_sense.v" "$root/rtl/bza_rr_sense_bank.v" "$root/rtl/bza_rr_load.v" \
  "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1rw.v" "$root/rtl/bza_ram_1r1w.v" \
  "$root/rtl/checkers/bza_rr_sense_chk.sv" "$root/rtl/checkers/bza_rr_load_chk.sv" \
  "$here/rr_sense_bench.sv" --top-module rr_sense_bench "$here/rr_sense_tb.cpp" -o rr_sense_tb \
  >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; echo "0 passed, 1 failed"; exit 1; }

passed=0
failed=0
run_case() {
  name=$1
  shift
  echo "rr_sense: $name"
  if "$build/obj/rr_sense_tb" "$@"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

for seed in 1 2; do
  run_case "intake rates, seed $seed" $seed rate +verilator+rand+reset+2 +verilator+seed+$seed
done
run_case "drained read released by fl_idle" 1 fence +verilator+rand+reset+2 +verilator+seed+1
for seed in 1 2 3 4; do
  run_case "random traffic, seed $seed" $seed 400000 +verilator+rand+reset+2 +verilator+seed+$seed
done

echo "rr_sense: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
