#!/usr/bin/env bash
# Read-recovery line, branch and cover point coverage

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [TEST_FILTER]" >&2
  exit 2
fi
mkdir -p "$1"
build=$(cd "$1" && pwd)
filter=${2:-.}
minimum=${COVERAGE_MIN:-90}

# Run the decoder's stall case on a coverage build, beside the tests
# The block's code never makes a decoder read wait on a pending column, so
# the decoder's unit testbench runs a shuffled code that does. It is built at
# low optimization because its model keeps every signal public, which takes
# more than ten minutes to compile at -O2.
rm -rf "$build/coverage" "$build/decoder"
mkdir -p "$build/decoder"
start=$(date +%s)
echo "running the decoder's stall case with coverage in $build/decoder"
(
  set -e
  tables="$build/decoder/tables"
  mkdir -p "$tables"
  python3 "$root/dv/code/gen_code.py" --shuffle --seed 6 --out "$tables"
  cd "$root"
  verilator --cc --exe --build --assert --x-assign unique --x-initial unique --coverage-line --coverage-user \
    -Wno-fatal --public-flat-rw --Mdir "$build/decoder/obj" -j 1 rtl/lint/bza_rr.vlt -I"$tables" -Irtl/include \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -CFLAGS "-I$tables -I$root/dv/rr_model" \
    rtl/bza_ram_1r1w.v rtl/bza_rr_ldpc_rot.v rtl/bza_rr_ldpc_lane.v rtl/bza_rr_ldpc_lanes.v \
    rtl/bza_rr_ldpc_core.v rtl/bza_rr_ldpc_mem.v rtl/bza_rr_ldpc_sched.v rtl/bza_rr_ldpc.v \
    rtl/checkers/bza_rr_ldpc_chk.sv --top-module bza_rr_ldpc dv/unit/rr_ldpc/ldpc_tb.cpp \
    dv/rr_model/ldpc_ref.cpp -o ldpc_tb
  "$build/decoder/obj/ldpc_tb" mixed hazard 7 60 +verilator+rand+reset+2 +verilator+seed+7 \
    "+coverage_file=$build/decoder/hazard.dat"
) > "$build/decoder.log" 2>&1 &
decoder=$!

# Run the tests on a coverage build
echo "running the read-recovery test list with coverage in $build"
COVERAGE=1 VERILATE=verilator "$root/dv/rr_tb/run_tests.sh" "$build" "$filter"
tests=$?
wait $decoder
units=$?
tail -n 1 "$build/decoder.log"
echo "built and ran the tests in $(( $(date +%s) - start )) s"

# Merge the data of every run
shopt -s nullglob
data=("$build"/coverage/*.dat "$build"/decoder/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data was written"
  exit 1
fi
echo "merging ${#data[@]} coverage files"
verilator_coverage --write "$build/merged.dat" "${data[@]}" || exit 1
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" > /dev/null || exit 1
echo "annotated sources in $build/annotated"

# Sum the block's RTL points and check the cover points
python3 "$root/dv/gc_tb/coverage_report.py" --block rr --root "$root" --minimum "$minimum" \
  --files "$root/rtl/bza_rr.f" --exclusions "$root/dv/rr_tb/coverage_exclusions.txt" \
  --data "$build/merged.dat" --kept "$build/kept" | tee "$build/summary.txt"
report=${PIPESTATUS[0]}

if [ $tests -ne 0 ] || [ $units -ne 0 ]; then
  echo "coverage: some read-recovery tests failed"
  exit 1
fi
if [ "$report" -ne 0 ]; then
  echo "coverage: read-recovery block below ${minimum}% or a cover point missed"
  exit 1
fi
echo "coverage: read-recovery block passed"
