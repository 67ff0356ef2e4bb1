#!/bin/sh
# FIFO wrapper tests, flop and RAM storage
# Usage: run.sh BUILD_DIR
set -eu

build=${1:-build/unit/fifo}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
verilate=${VERILATE:-verilator}
jobs=${JOBS:-4}
mkdir -p "$build"
status=0
for shape in 9x5 31x24 9x512 20x300 32x129; do
  width=${shape%x*}
  depth=${shape#*x}
  echo "fifo: building width $width depth $depth with $verilate"
  $verilate --cc --exe --build -j "$jobs" --assert --x-assign unique --x-initial unique \
    -GWIDTH=$width -GDEPTH=$depth --top-module bza_fifo --Mdir "$build/$shape" \
    -CFLAGS "-O2 -DWIDTH=$width -DDEPTH=$depth" "$root/rtl/bza_fifo.v" "$root/rtl/bza_ram_1r1w.v" \
    "$here/fifo_tb.cpp" -o fifo_tb >"$build/$shape.log" 2>&1 || { cat "$build/$shape.log"; exit 1; }
  for seed in 1 2; do
    "$build/$shape/fifo_tb" +seed=$seed +verilator+rand+reset+2 +verilator+seed+$seed || status=1
  done
done
exit $status
