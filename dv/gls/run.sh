#!/usr/bin/env bash
# Synthesized netlist checks

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
if [ $# -lt 4 ]; then
  echo "usage: $0 BLOCK BUILD_DIR NETLIST MACRO_MODEL..." >&2
  exit 2
fi
block=$1
mkdir -p "$2"
build=$(cd "$2" && pwd)
netlist=$3
shift 3
macro_models=("$@")
cell_models=()
for file in ${CELL_MODELS:-}; do
  cell_models+=("$file")
done
jobs=${JOBS:-4}
limit=${TEST_TIMEOUT:-900}
passed=0
failed=0

pass() {
  echo "gls: PASS $1"
  passed=$((passed + 1))
}

fail() {
  echo "gls: FAIL $1"
  failed=$((failed + 1))
}

finish() {
  echo "gls: $block: $passed passed, $failed failed"
  [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
  exit
}

# Choose the top, harness and tests of the block
case $block in
  awc)
    top=bza_awc_top
    harness=(dv/tb dv/model)
    includes=(dv/tb dv/model sw)
    default_tests="smoke:1 random_mix:101"
    ;;
  gc)
    top=bza_gc_top
    harness=(dv/gc_tb dv/gc_model)
    includes=(dv/gc_tb dv/gc_model)
    default_tests="gc_smoke:1 gc_random:1"
    ;;
  rr)
    # Name the model's sources, because its self-tests have their own main
    top=bza_rr_top
    harness=(dv/rr_tb dv/rr_model/ldpc_ref.cpp dv/rr_model/rr_ref_model.cpp)
    includes=(dv/rr_tb dv/rr_model)
    default_tests="rr_smoke:1"
    ;;
  *)
    fail "unknown block $block (awc, gc or rr)"
    finish
    ;;
esac
tests=${GLS_TESTS:-$default_tests}

# Check the inputs
# GLS_VERILATE builds the C++ harness and takes Verilator's options.
# GLS_SIMULATE is the four-state simulator with cell timing off.
if [ -z "${GLS_VERILATE:-}" ] || [ -z "${GLS_SIMULATE:-}" ]; then
  fail "GLS_VERILATE and GLS_SIMULATE must name the simulator commands"
  finish
fi
if [ ${#cell_models[@]} -eq 0 ]; then
  fail "CELL_MODELS lists no cell models"
  finish
fi
for file in "$netlist" "${macro_models[@]}" "${cell_models[@]}"; do
  [ -f "$file" ] || fail "$file is missing"
done
[ "$failed" -eq 0 ] || finish
netlist=$(readlink -f "$netlist")
models=()
for file in "${cell_models[@]}" "${macro_models[@]}"; do
  models+=("$(readlink -f "$file")")
done
cells=$(grep -c '^  [A-Za-z_][A-Za-z0-9_]* [^ ]* *($' "$netlist")
echo "gls: $top netlist $netlist, $cells cells"

# Collect the harness sources, every C++ file of a folder or one file
shopt -s nullglob
sources=()
for entry in "${harness[@]}"; do
  if [ -f "$root/$entry" ]; then
    sources+=("$root/$entry")
  else
    sources+=("$root/$entry"/*.cpp)
  fi
done
shopt -u nullglob
flags=()
for folder in "${includes[@]}"; do
  flags+=(-CFLAGS "-I$root/$folder")
done

# Build the top-level harness on the netlist
# The bound checkers attach to RTL modules, which the flat netlist no longer
# has, so they are left out. The harness reads only the top-level ports.
echo "gls: building the harness of ${harness[*]} with $GLS_VERILATE, without the bound checkers of the RTL"
options=(--cc --exe --build -j "$jobs" --assert --x-initial unique --x-assign unique -O2
  -Wno-fatal -Wno-lint -Wno-style --top-module "$top" --Mdir "$build/harness"
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" "${flags[@]}")
start=$(date +%s)
rm -rf "$build/harness"
if [ ${#sources[@]} -gt 0 ] && (cd "$root" && $GLS_VERILATE "${options[@]}" "${models[@]}" "$netlist" \
  "${sources[@]}") > "$build/harness.log" 2>&1 && [ -x "$build/harness/V$top" ]; then
  echo "gls: harness built in $(($(date +%s) - start)) s"

  # Run the top-level tests
  mkdir -p "$build/logs"
  for entry in $tests; do
    name=${entry%%:*}
    seed=${entry#*:}
    log="$build/logs/${name}_$seed.log"
    echo "gls: running $name seed=$seed"
    began=$(date +%s)
    timeout "$limit" "$build/harness/V$top" "+test=$name" "+seed=$seed" +verilator+rand+reset+2 \
      "+verilator+seed+$seed" > "$log" 2>&1
    code=$?
    took=$(($(date +%s) - began))
    result=$(grep -m 1 '^RESULT' "$log")
    if [ $code -eq 0 ] && grep -q '^RESULT PASS' "$log"; then
      pass "netlist test $name seed=$seed in $took s: ${result#RESULT PASS }"
    else
      fail "netlist test $name seed=$seed (exit $code), see $log"
      grep -m 3 '^FAIL' "$log" | sed 's/^/    /'
    fi
  done
else
  [ -f "$build/harness.log" ] && tail -n 30 "$build/harness.log"
  fail "harness build, see $build/harness.log"
fi

# Run the reset check from unknown state
# check_reset NETLIST LOG runs the testbench and returns the simulator's exit
# code, or 3 if the run printed no verdict.
mkdir -p "$build/reset_x"
check_reset() {
  $GLS_SIMULATE -I "$build/reset_x" "${models[@]}" "$1" "$root/dv/gls/reset_x_tb.sv" \
    --top reset_x_tb > "$2" 2>&1
  local code=$?
  grep -q '^reset-x: \(PASS\|FAIL\)\|: FAIL, ' "$2" || return 3
  return $code
}
echo "gls: listing the control outputs of $top"
if python3 "$root/dv/gls/top_ports.py" "$netlist" "$top" "$build/reset_x/top_ports.svh"; then
  echo "gls: running reset from unknown state with $GLS_SIMULATE"
  began=$(date +%s)
  check_reset "$netlist" "$build/reset_x/netlist.log"
  code=$?
  took=$(($(date +%s) - began))
  if [ $code -eq 0 ] && grep -q '^reset-x: PASS' "$build/reset_x/netlist.log"; then
    pass "reset from unknown state in $took s: $(grep -m 1 '^reset-x: PASS' "$build/reset_x/netlist.log" |
      sed 's/^reset-x: PASS, //')"
  else
    fail "reset from unknown state (exit $code), see $build/reset_x/netlist.log"
    grep -m 5 'ERROR' "$build/reset_x/netlist.log" | sed 's/^/    /'
  fi

  # Show that the check fails with the resets tied off
  # Every asynchronous reset and set pin on rst_n is tied inactive in a copy
  # of the netlist, so its control outputs start unknown and the check must
  # report them.
  began=$(date +%s)
  tied=$(grep -c '\.\(RESETN\|SETN\)(rst_n)' "$netlist")
  sed "s/\.\(RESETN\|SETN\)(rst_n)/.\1(1'b1)/" "$netlist" > "$build/reset_x/no_reset.v"
  check_reset "$build/reset_x/no_reset.v" "$build/reset_x/no_reset.log"
  code=$?
  if [ "$tied" -gt 0 ] && [ $code -eq 1 ] && grep -q ' is x' "$build/reset_x/no_reset.log"; then
    pass "reset check fails as it must with $tied reset pins tied off, in $(($(date +%s) - began)) s"
  else
    fail "reset check with $tied reset pins tied off did not fail as it must (exit $code), see $build/reset_x/no_reset.log"
  fi
  rm -f "$build/reset_x/no_reset.v"
else
  fail "the control outputs could not be listed from $netlist"
fi

finish
