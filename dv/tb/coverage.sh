#!/usr/bin/env bash
# Line and branch coverage of the RTL over the top-level test list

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
echo "running the test list with coverage in $build"
COVERAGE=1 VERILATE=verilator "$root/dv/tb/run_tests.sh" "$build" "$filter"
tests=$?

# Merge the data of every run
shopt -s nullglob
data=("$build"/coverage/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data was written"
  exit 1
fi
echo "merging ${#data[@]} coverage files"
verilator_coverage --write "$build/merged.dat" "${data[@]}" || exit 1
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" || exit 1
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" > /dev/null || exit 1
echo "annotated sources in $build/annotated"

# Sum the points of the RTL files; the bound checkers are not design code
awk -v root="$root/" -v minimum="$minimum" '
  /^SF:/ {
    file = substr($0, 4)
    if (index(file, root) == 1) file = substr(file, length(root) + 1)
    keep = file ~ /^rtl\// && file !~ /^rtl\/checkers\//
    if (keep) files[file] = 1
    next
  }
  !keep { next }
  /^DA:/ {
    split(substr($0, 4), f, ",")
    key = file SUBSEP f[1]
    if (!(key in line_hits)) { lines[file]++; line_hits[key] = 0 }
    if (f[2] > 0 && line_hits[key] == 0) { line_hits[key] = 1; lines_hit[file]++ }
    next
  }
  /^BRDA:/ {
    split(substr($0, 6), f, ",")
    branches[file]++
    if (f[4] != "-" && f[4] > 0) branches_hit[file]++
  }
  function percent(hit, all) { return all ? 100.0 * hit / all : 100.0 }
  END {
    for (file in files) {
      total_lines += lines[file]; total_lines_hit += lines_hit[file]
      total_branches += branches[file]; total_branches_hit += branches_hit[file]
      printf "%6.1f %6.1f %5d %5d  %s\n", percent(lines_hit[file], lines[file]),
        percent(branches_hit[file], branches[file]), lines[file], branches[file], file | "sort -n"
    }
    close("sort -n")
    line_total = percent(total_lines_hit, total_lines)
    branch_total = percent(total_branches_hit, total_branches)
    printf "RTL lines %.1f%% (%d of %d), branches %.1f%% (%d of %d), required %d%%\n", line_total,
      total_lines_hit, total_lines, branch_total, total_branches_hit, total_branches, minimum
    exit !(line_total >= minimum && branch_total >= minimum)
  }' "$build/merged.info" > "$build/summary.txt"
below=$?
echo "  line%  branch% lines branches  file"
cat "$build/summary.txt"

if [ $tests -ne 0 ]; then
  echo "coverage: some tests failed"
  exit 1
fi
if [ $below -ne 0 ]; then
  echo "coverage: below ${minimum}%"
  exit 1
fi
