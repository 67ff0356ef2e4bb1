#!/usr/bin/env bash
# Collector line, branch and cover point coverage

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

# Run the tests on a coverage build
rm -rf "$build/coverage"
echo "running the collector's test list with coverage in $build"
start=$(date +%s)
COVERAGE=1 VERILATE=verilator "$root/dv/gc_tb/run_tests.sh" "$build" "$filter"
tests=$?
echo "built and ran the tests in $(( $(date +%s) - start )) s"

# Merge the data of every run
shopt -s nullglob
data=("$build"/coverage/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data was written"
  exit 1
fi
echo "merging ${#data[@]} coverage files"
verilator_coverage --write "$build/merged.dat" "${data[@]}" || exit 1
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" > /dev/null || exit 1
echo "annotated sources in $build/annotated"

# Sum the collector's RTL points and check the cover points
python3 "$root/dv/gc_tb/coverage_report.py" --root "$root" --minimum "$minimum" \
  --files "$root/rtl/bza_gc.f" --exclusions "$root/dv/gc_tb/coverage_exclusions.txt" \
  --data "$build/merged.dat" --kept "$build/kept" | tee "$build/summary.txt"
report=${PIPESTATUS[0]}

if [ $tests -ne 0 ]; then
  echo "coverage: some collector tests failed"
  exit 1
fi
if [ "$report" -ne 0 ]; then
  echo "coverage: collector below ${minimum}% or a cover point missed"
  exit 1
fi
echo "coverage: collector passed"
