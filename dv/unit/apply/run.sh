#!/bin/sh
# Apply engine unit test
set -e
build=${1:-build/unit/apply}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-8}
mkdir -p "$build"
echo "apply: building with $verilate"
$verilate --cc --exe --build --assert --x-assign unique --x-initial unique \
  -Wno-fatal --Mdir "$build/obj" -j "$jobs" -CFLAGS -O2 \
  "$root/rtl/lint/bza_awc.vlt" -I"$root/rtl/include" \
  "$root/rtl/bza_apply.v" "$root/rtl/bza_ap_issue.v" "$root/rtl/bza_ap_history.v" \
  "$root/rtl/bza_ap_complete.v" "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" \
  "$root/rtl/checkers/bza_apply_chk.sv" \
  --top-module bza_apply "$here/apply_tb.cpp" -o apply_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }
echo "apply: running"
"$build/obj/apply_tb" +verilator+rand+reset+2
