#!/bin/sh
# Journal writer, commit sequencer and CRC unit tests
# Usage: run.sh BUILD_DIR
set -eu

build=${1:-build/unit/journal}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}
mkdir -p "$build"

common="--cc --exe --build -j $jobs --assert --x-assign unique --x-initial unique
  $root/rtl/lint/bza_awc.vlt -I$root/rtl/include"
cflags="-O2 -std=c++17 -I$root/dv/model"

echo "journal: building the CRC testbench with $verilate"
$verilate $common --Mdir "$build/crc" --top-module bza_crc32c -CFLAGS "$cflags" \
  "$root/rtl/bza_crc32c.v" "$here/crc_tb.cpp" -o crc_tb >"$build/crc.log" 2>&1 ||
  { cat "$build/crc.log"; exit 1; }

echo "journal: building the journal testbench with $verilate"
$verilate $common --Mdir "$build/journal" --top-module tb_journal_unit -CFLAGS "$cflags" \
  "$here/tb_journal_unit.sv" "$root/rtl/bza_commit_seq.v" "$root/rtl/bza_cs_gc.v" \
  "$root/rtl/bza_journal_wr.v" "$root/rtl/bza_jw_build.v" "$root/rtl/bza_jw_release.v" "$root/rtl/bza_crc32c.v" "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" \
  "$root/rtl/checkers/bza_commit_seq_chk.sv" "$root/rtl/checkers/bza_journal_wr_chk.sv" \
  "$here/journal_tb.cpp" -o journal_tb >"$build/journal.log" 2>&1 ||
  { cat "$build/journal.log"; exit 1; }

status=0
for seed in 1 2; do
  echo "journal: CRC seed $seed"
  "$build/crc/crc_tb" +seed=$seed +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
for seed in 1 2 3 4; do
  echo "journal: seed $seed"
  "$build/journal/journal_tb" +seed=$seed +verilator+rand+reset+2 +verilator+seed+$seed || status=1
done
exit $status
