#!/bin/sh
# Build and run the shadow map, program tracker and intake unit testbenches.
# Usage: run.sh BUILD_DIR [SEEDS]
set -eu

build=${1:?usage: run.sh BUILD_DIR [SEEDS]}
seeds=${2:-"1 2"}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
rtl="$root/rtl"
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}

# Build one testbench into its own folder
build_tb() {
  name=$1
  top=$2
  shift 2
  out="$build/$name"
  echo "== building $name with $verilate"
  mkdir -p "$out"
  $verilate --cc --exe --build -j "$jobs" \
    --top-module "$top" \
    --assert --x-initial unique --x-assign unique \
    -I"$rtl/include" \
    -CFLAGS "-O2 -std=c++17" \
    -Mdir "$out" -o "$name" \
    "$@" >"$out/build.log" 2>&1 || {
    cat "$out/build.log"
    exit 1
  }
}

build_tb tb_shadow_map bza_shadow_map \
  "$rtl/bza_shadow_map.v" "$rtl/bza_sm_free_list.v" "$rtl/bza_fifo.v" "$rtl/bza_ram_1r1w.v" \
  "$rtl/checkers/bza_shadow_map_chk.sv" "$here/tb_shadow_map.cpp"

build_tb tb_prog_tracker tb_tracker_top \
  "$here/tb_tracker_top.sv" "$rtl/bza_prog_tracker.v" "$rtl/bza_pt_retire.v" "$rtl/bza_pt_slots.v" \
  "$rtl/bza_shadow_map.v" "$rtl/bza_sm_free_list.v" "$rtl/bza_fifo.v" "$rtl/bza_ram_1r1w.v" \
  "$rtl/checkers/bza_prog_tracker_chk.sv" "$rtl/checkers/bza_shadow_map_chk.sv" "$here/tb_prog_tracker.cpp"

build_tb tb_intake bza_intake \
  "$rtl/bza_intake.v" "$rtl/bza_fifo.v" "$rtl/checkers/bza_intake_chk.sv" "$here/tb_intake.cpp"

for seed in $seeds; do
  echo "== running tb_shadow_map, seed $seed"
  "$build/tb_shadow_map/tb_shadow_map" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" +cycles=60000
  echo "== running tb_prog_tracker, seed $seed"
  "$build/tb_prog_tracker/tb_prog_tracker" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed"
  echo "== running tb_intake, seed $seed"
  "$build/tb_intake/tb_intake" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed"
done
