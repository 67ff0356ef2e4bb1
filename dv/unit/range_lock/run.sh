#!/bin/sh
# Range lock unit testbench, built at full size and at the formal size
# Usage: run.sh BUILD_DIR [CYCLES]
set -eu

build=${1:?usage: run.sh BUILD_DIR [CYCLES]}
cycles=${2:-40000}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}

for slots in 64 4; do
  out="$build/slots$slots"
  echo "== building range lock testbench with $verilate, $slots slots"
  mkdir -p "$out"
  $verilate --cc --exe --build -j "$jobs" \
    --top-module bza_range_lock -GSLOTS="$slots" \
    --assert --x-initial unique --x-assign unique \
    -I"$root/rtl/include" \
    -CFLAGS "-O2 -std=c++17 -DRL_SLOTS=$slots -I$here" \
    -Mdir "$out" -o tb_range_lock \
    "$root/rtl/bza_range_lock.v" \
    "$root/rtl/bza_rl_slot_table.v" \
    "$root/rtl/checkers/bza_range_lock_chk.sv" \
    "$here/tb_range_lock.cpp" "$here/bench.cpp" "$here/traffic.cpp" \
    "$here/range_lock_model.cpp" >"$out/build.log" 2>&1 || {
    cat "$out/build.log"
    exit 1
  }
  echo "== running range lock testbench, $slots slots"
  "$out/tb_range_lock" +verilator+rand+reset+2 +verilator+seed+1 --cycles "$cycles"
done
