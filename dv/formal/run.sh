#!/bin/bash
# Formal proofs
#
# Usage: dv/formal/run.sh [BUILD_DIR]
# Runs every task of every SymbiYosys setup in this folder side by side and
# prints one line per task. A proof that fails, ends undecided or is cut off by
# the time limit fails the run, and so does a cover that is not reached.

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "${1:-$root/build/formal}"
build=$(cd "${1:-$root/build/formal}" && pwd)
# Allow 900 s per task
# The slowest task (bza_axi_port write_slow) took up to 270 s when all tasks
# shared eight cores with other jobs, so 420 s left too little margin.
limit=${FORMAL_TIME_LIMIT:-900}

# Check the tools
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# Setup and task of every run
jobs=(
  "bza_range_lock prove"
  "bza_range_lock cover"
  "bza_sm_free prove"
  "bza_sm_free cover"
  "bza_pwr_ctl prove"
  "bza_pwr_ctl cover"
  "bza_axi_port write"
  "bza_axi_port read"
  "bza_axi_port write_slow"
  "bza_axi_port read_slow"
  "bza_axi_port w_order"
  "bza_axi_port cover"
  "bza_ap_issue prove"
  "bza_ap_issue cover"
  "bza_replay prove"
  "bza_replay prove_slow"
  "bza_replay cover"
  "bza_commit_seq_summary prove"
  "bza_commit_seq_summary replay"
  "bza_commit_seq_summary cover"
  "bza_l2p_read_release prove"
  "bza_l2p_read_release prove_slow"
  "bza_l2p_read_release cover"
  "bza_gc_table prove"
  "bza_gc_table cover"
  "bza_gc_table_wait prove"
  "bza_gc_table_wait cover"
  "bza_gc_erase prove"
  "bza_gc_erase cover"
  "bza_gc_erase_free prove"
  "bza_gc_erase_free cover"
  "bza_gc_erase_head prove"
  "bza_gc_erase_head prove_loaded"
  "bza_gc_erase_head cover"
  "bza_gc_move prove"
  "bza_gc_move strays"
  "bza_gc_move cover"
  "bza_gc_move cover_remap"
  "bza_gc_move cover_strays"
  "bza_gc_freeze prove"
  "bza_gc_freeze ports"
  "bza_gc_freeze cover"
  "bza_rr_ldpc prove"
  "bza_rr_ldpc hazard"
  "bza_rr_ldpc cover"
  "bza_rr_sense prove"
  "bza_rr_sense load"
  "bza_rr_sense drain"
  "bza_rr_sense cover"
  "bza_rr_seq prove"
  "bza_rr_seq issue"
  "bza_rr_seq end_wait"
  "bza_rr_seq cover"
)

# Start every run
declare -A pids
for job in "${jobs[@]}"; do
  read -r setup task <<< "$job"
  name="${setup}_$task"
  if [ ! -f "$root/dv/formal/$setup.sby" ]; then
    echo "formal $name: $setup.sby is missing"
    continue
  fi
  echo "formal $name: running (limit $limit s)"
  (cd "$root/dv/formal" &&
    exec timeout "$limit" sby -f -d "$build/$name" "$setup.sby" "$task") > "$build/$name.log" 2>&1 &
  pids[$name]=$!
done

# Read the value of one option of a task
option() {
  local file=$1 task=$2 key=$3
  sed -n -e "s/^$task: *$key  *//p" -e "s/^$key  *//p" "$file" | head -n 1
}

# Report each run as it is collected
passed=0
failed=0
start=$SECONDS
for job in "${jobs[@]}"; do
  read -r setup task <<< "$job"
  name="${setup}_$task"
  log="$build/$name.log"
  if [ -z "${pids[$name]:-}" ]; then
    failed=$((failed + 1))
    continue
  fi
  wait "${pids[$name]}"
  status=$?
  depth=$(option "$root/dv/formal/$setup.sby" "$task" depth)
  engine=$(sed -n "s/^summary: engine_0 (\([^)]*\)).*/\1/p" "$build/$name/status" 2> /dev/null | head -n 1)
  [ -n "$engine" ] || engine=$(grep -m1 -o 'engine_0 ([^)]*)' "$log" | sed 's/engine_0 (\(.*\))/\1/')

  if [ "$status" -eq 124 ]; then
    echo "FAIL: $name: cut off after $limit s"
    failed=$((failed + 1))
  elif [ "$status" -ne 0 ] || ! grep -q 'DONE (PASS' "$log"; then
    echo "FAIL: $name: exit $status, see $log"
    grep -E 'summary: +(failed|counterexample|unreached)|DONE' "$log" | sed 's/^SBY [0-9:]* \[[^]]*\] /  /' | tail -n 4
    failed=$((failed + 1))
  elif grep -q 'successful proof by k-induction' "$log"; then
    echo "PASS: $name: proved by k-induction at depth $depth ($engine)"
    passed=$((passed + 1))
  elif [ "$task" = prove ] && grep -q 'returned PASS' "$log"; then
    echo "PASS: $name: proved by PDR ($engine)"
    passed=$((passed + 1))
  elif [ "$(option "$root/dv/formal/$setup.sby" "$task" mode)" = cover ]; then
    count=$(grep -c 'Reached cover statement' "$log")
    last=$(grep 'Reached cover statement' "$log" | sed 's/.* in step \([0-9]*\) .*/\1/' | sort -n | tail -n 1)
    echo "PASS: $name: $count covers reached, the last at step $last of $depth ($engine)"
    passed=$((passed + 1))
  else
    echo "FAIL: $name: passed without a proof, see $log"
    failed=$((failed + 1))
  fi
done

echo "formal: $passed passed, $failed failed in $((SECONDS - start)) s"
[ "$passed" -gt 0 ] && [ "$failed" -eq 0 ]
