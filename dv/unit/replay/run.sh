#!/bin/sh
# Replay engine unit test
# Usage: run.sh BUILD_DIR
set -eu

build=${1:-build/replay}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}
mkdir -p "$build"

echo "replay: building the testbench"
${VERILATE:-verilator} --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
  "$root/rtl/lint/bza_awc.vlt" -I"$root/rtl/include" --Mdir "$build/obj" \
  --top-module bza_replay -CFLAGS "-O2 -std=c++17" \
  "$root/rtl/bza_replay.v" "$root/rtl/bza_rp_fetch.v" "$root/rtl/bza_rp_walk.v" \
  "$root/rtl/bza_crc32c.v" "$root/rtl/bza_ram_1r1w.v" \
  "$root/rtl/checkers/bza_replay_chk.sv" \
  "$here/replay_tb.cpp" -o replay_tb >"$build/build.log" 2>&1 ||
  { cat "$build/build.log"; exit 1; }

status=0
for seed in 1 2 3; do
  echo "replay: seed $seed"
  "$build/obj/replay_tb" +seed=$seed +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
