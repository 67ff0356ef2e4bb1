#!/usr/bin/env bash
# Mutant runner
# Usage: run.sh BUILD_DIR [ID...]

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [ID...]" >&2
  exit 2
fi
mkdir -p "$1"
build=$(cd "$1" && pwd)
shift
table="$here/mutants.tsv"
jobs=${JOBS:-$(nproc 2>/dev/null || echo 4)}
limit=${MUTANT_TIMEOUT:-900}
# Build each test with two jobs, since JOBS tests already run side by side
build_jobs=${MUTANT_BUILD_JOBS:-2}
# Keep each copy and its build only when asked, because 109 of them fill a disk
keep=${MUTANT_KEEP:-0}
verilate=${VERILATE:-verilator}

# Read the table
declare -A file line class old new test arguments waiver
ids=()
while IFS=$'\t' read -r id f l c _ o n t a w; do
  case "$id" in '#'* | id | '') continue ;; esac
  file[$id]=$f line[$id]=$l class[$id]=$c old[$id]=$o new[$id]=$n
  test[$id]=$t arguments[$id]=$a waiver[$id]=$w
  ids+=("$id")
done <"$table"
if [ $# -gt 0 ]; then
  for id in "$@"; do
    [ -n "${file[$id]:-}" ] || { echo "mutants: no row $id in the table" >&2; exit 2; }
  done
  ids=("$@")
fi
mapfile -t tests < <(for id in "${ids[@]}"; do echo "${test[$id]}"; done | sort -u)
echo "mutants: ${#ids[@]} mutants and ${#tests[@]} unmutated tests, $jobs at a time, $limit s each"
echo "mutants: building with $verilate"

# Copy the tree without build products
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | tar -C "$1" -xf -
}

# Name the build folder of a test script
test_name() {
  basename "$(dirname "$1")"
}

# Run one test script from a copy
# Every test script exits 1 for a build failure and a failing test alike, so
# the script builds through verilate.sh, which records each failed build.
# Verilator's and make's exit messages are also taken as a failed build.
run_test() {
  local tree=$1 script=$2 args=$3 out=$4 log=$5
  local record="$log.build"
  local extra=()
  [ "$args" != "-" ] && read -r -a extra <<<"$args"
  rm -f "$record"
  JOBS=$build_jobs VERILATE="$here/verilate.sh" MUTANT_VERILATE="$verilate" MUTANT_BUILD_RECORD="$record" \
    timeout --kill-after=10 "$limit" "$tree/$script" "$out" "${extra[@]}" >"$log" 2>&1
  local code=$?
  if [ $code -eq 124 ] || [ $code -eq 137 ]; then
    echo timeout
  elif [ -s "$record" ]; then
    echo "no build"
  elif [ $code -eq 0 ]; then
    echo pass
  elif grep -Eq '%Error: Exiting due to|make(\[[0-9]+\])?: \*\*\*' "$log"; then
    echo "no build"
  else
    echo fail
  fi
}

# Run one test on the unmutated tree
run_baseline() {
  local script=$1 args=$2 name began result
  name=$(test_name "$script")
  began=$(date +%s)
  rm -rf "$build/baseline/$name"
  result=$(run_test "$build/baseline/tree" "$script" "$args" "$build/baseline/$name" \
    "$build/baseline/$name.log")
  echo "$result" >"$build/baseline/$name.result"
  echo "$name"$'\t'"$(($(date +%s) - began))" >"$build/baseline/$name.seconds"
  [ "$keep" = 1 ] || rm -rf "$build/baseline/$name"
  echo "mutants: unmutated $name $result ($(($(date +%s) - began)) s)"
}

# Apply one mutant to its own copy and run its test
run_mutant() {
  local id=$1
  local dir="$build/$id"
  local target="$dir/tree/${file[$id]}"
  local began result note=""
  began=$(date +%s)
  rm -rf "$dir"
  copy_tree "$dir/tree"
  if [ ! -f "$target" ] ||
    [ "$(sed -n "${line[$id]}p" "$target" | sed -e 's|//.*||' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')" != "${old[$id]}" ]; then
    result="line gone"
    [ -f "$target" ] && note=$(grep -nF -- "${old[$id]}" "$target" | cut -d: -f1 | paste -sd, -)
    [ -n "$note" ] && note="old text now on line $note"
  else
    NEW="${new[$id]}" awk -v number="${line[$id]}" \
      'NR == number { match($0, /^[ ]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next } { print }' \
      "$target" >"$target.new" && mv "$target.new" "$target"
    case $(run_test "$dir/tree" "${test[$id]}" "${arguments[$id]}" "$dir/out" "$dir/test.log") in
      pass) result=survived ;;
      fail) result=killed ;;
      timeout) result=timeout ;;
      *) result="no build" ;;
    esac
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$(($(date +%s) - began))" >"$dir/result"
  [ "$keep" = 1 ] || rm -rf "$dir/tree" "$dir/out"
  echo "mutants: $id $result ($(($(date +%s) - began)) s)${note:+, $note}"
}

# Order the jobs, slowest tests first by the times of the last run
declare -A seconds
if [ -f "$build/seconds.tsv" ]; then
  while IFS=$'\t' read -r name took; do seconds[$name]=$took; done <"$build/seconds.tsv"
fi
mapfile -t order < <(
  {
    for script in "${tests[@]}"; do echo "${seconds[$(test_name "$script")]:-0} 1 test $script"; done
    for id in "${ids[@]}"; do echo "${seconds[$(test_name "${test[$id]}")]:-0} 0 mutant $id"; done
  } | sort -k1,1nr -k2,2nr -s | cut -d' ' -f3-
)

# Run the unmutated tests and the mutants in one pool
mkdir -p "$build/baseline"
rm -f "$build"/baseline/*.result "$build"/baseline/*.seconds
copy_tree "$build/baseline/tree"
started=$(date +%s)
for job in "${order[@]}"; do
  kind=${job%% *}
  name=${job#* }
  if [ "$kind" = test ]; then
    args="-"
    for id in "${ids[@]}"; do
      [ "${test[$id]}" = "$name" ] && args=${arguments[$id]} && break
    done
    run_baseline "$name" "$args" &
  else
    run_mutant "$name" &
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait
[ "$keep" = 1 ] || rm -rf "$build/baseline/tree"
cat "$build"/baseline/*.seconds >"$build/seconds.tsv" 2>/dev/null

# Report
results="$build/results.tsv"
printf 'id\tfile\tline\tclass\tresult\ttest\twaiver\n' >"$results"
passed=0
failed=0
waived=0
for id in "${ids[@]}"; do
  result=$(cut -f2 "$build/$id/result" 2>/dev/null)
  [ -n "$result" ] || result="no result"
  unmutated=$(cat "$build/baseline/$(test_name "${test[$id]}").result" 2>/dev/null)
  if [ "$unmutated" != pass ] && [ "$result" != "line gone" ]; then
    result="no baseline"
  fi
  if [ "$result" = killed ]; then
    passed=$((passed + 1))
  elif [ "$result" = survived ] && [ "${waiver[$id]}" != "-" ]; then
    result="survived, waived"
    waived=$((waived + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${file[$id]}" "${line[$id]}" "${class[$id]}" \
    "$result" "${test[$id]}" "${waiver[$id]}" >>"$results"
done
echo
column -t -s $'\t' "$results" | cut -c1-150
echo
echo "mutants: results in $results, run took $(($(date +%s) - started)) s"
for script in "${tests[@]}"; do
  name=$(test_name "$script")
  unmutated=$(cat "$build/baseline/$name.result" 2>/dev/null)
  [ "$unmutated" = pass ] || echo "mutants: $script fails on the unmutated RTL, see $build/baseline/$name.log"
done
[ $waived -gt 0 ] && echo "mutants: $waived waived survivors"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
