#!/bin/bash
# Protocol model checks
#
# Usage: dv/protocol/run.sh [BUILD_DIR]
# Builds every configuration of the Murphi models with rumur, runs it and
# fails if a check fails, a run is cut off by the time limit, or a variant
# that must show a counterexample passes.

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-3}
only=${MODEL_ONLY:-}
mkdir -p "$build"

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found (apt package rumur for the model checker)"
    exit 1
  fi
done

passed=0
failed=0

# Build one configuration and run it
# run NAME MODEL EXPECT [SWITCH=VALUE ...], EXPECT is pass or fail
run() {
  local name=$1 model=$2 expect=$3
  shift 3
  if [ -n "$only" ] && ! [[ $name =~ $only ]]; then
    return
  fi
  local source="$build/$name.m"
  cp "$root/dv/protocol/$model" "$source"
  local setting key value
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $key: " "$source"; then
      echo "FAIL: $name: no constant $key in $model"
      failed=$((failed + 1))
      return
    fi
    sed -i "s/^  $key: [a-z0-9]*;/  $key: $value;/" "$source"
  done

  echo "model $name: building"
  if ! rumur --threads "$threads" --deadlock-detection stuck --output "$build/$name.c" "$source" > "$build/$name.gen.log" 2>&1 \
    || ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "FAIL: $name: build failed, see $build/$name.gen.log and $build/$name.cc.log"
    failed=$((failed + 1))
    return
  fi

  echo "model $name: running (limit ${limit} s)"
  local start=$SECONDS status
  timeout "$limit" stdbuf -oL "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -E '^[[:space:]]*[0-9]+ states,' "$build/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')

  if [ "$status" -eq 124 ]; then
    echo "FAIL: $name: cut off after ${limit} s"
    failed=$((failed + 1))
  elif [ "$expect" = pass ] && [ "$status" -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "PASS: $name: ${states:-no count} (${took} s)"
    passed=$((passed + 1))
  elif [ "$expect" = fail ] && [ "$status" -ne 0 ] && grep -q 'error trace' "$build/$name.log"; then
    echo "PASS: $name: counterexample as expected: $(grep -A2 'error trace for' "$build/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')"
    passed=$((passed + 1))
  elif [ "$expect" = fail ] && [ "$status" -ne 0 ] && grep -q 'liveness property .* violated' "$build/$name.log"; then
    echo "PASS: $name: counterexample as expected: $(grep -m 1 -o 'liveness property .* violated' "$build/$name.log")"
    passed=$((passed + 1))
  else
    echo "FAIL: $name: expected $expect, exit $status, see $build/$name.log"
    grep -A2 'error trace for' "$build/$name.log" | tail -n 1
    grep -m 1 -o 'liveness property .* violated' "$build/$name.log"
    failed=$((failed + 1))
  fi
}

# Message-level protocol, one configuration per concern
run msg_failures bza_messages.m pass \
  POWER_FAIL=false HOST_READS=false GC_REMAPS=false AXI_ERRORS=false REPLAY_CHECK=false
run msg_reads bza_messages.m pass \
  POWER_FAIL=false PROGRAM_FAILS=false GC_REMAPS=false AXI_ERRORS=false REPLAY_CHECK=false
run msg_gc bza_messages.m pass \
  POWER_FAIL=false PROGRAM_FAILS=false HOST_READS=false AXI_ERRORS=false REPLAY_CHECK=false \
  GC_ANY_MU=false GC_ONE_AT_A_TIME=true
run msg_power_failures bza_messages.m pass \
  HOST_READS=false GC_REMAPS=false RING=3 SEQM=6 NPPA=4
run msg_power_gc bza_messages.m pass \
  HOST_READS=false PROGRAM_FAILS=false GC_ANY_MU=false GC_ONE_AT_A_TIME=true RING=3 SEQM=6 \
  NPPA=4

# Drain without power failure at the power-fail sizes
run msg_failures_small bza_messages.m pass \
  POWER_FAIL=false HOST_READS=false GC_REMAPS=false AXI_ERRORS=false REPLAY_CHECK=false RING=3 SEQM=6 NPPA=4
run msg_gc_small bza_messages.m pass \
  POWER_FAIL=false PROGRAM_FAILS=false HOST_READS=false AXI_ERRORS=false REPLAY_CHECK=false \
  GC_ANY_MU=false GC_ONE_AT_A_TIME=true RING=3 SEQM=6 NPPA=4

# Range-lock pipeline
run pipe bza_range_lock_pipe.m pass

# Variants that must show the counterexamples listed in the README
run msg_early_unlock bza_messages.m fail \
  POWER_FAIL=false PROGRAM_FAILS=false GC_REMAPS=false HOST_READS=false AXI_ERRORS=false REPLAY_CHECK=false \
  EARLY_UNLOCK=true
run msg_abort_frees_early bza_messages.m fail \
  POWER_FAIL=false HOST_READS=false GC_REMAPS=false AXI_ERRORS=false REPLAY_CHECK=false \
  ABORT_WAITS_PREFETCH=false
run msg_gc_source_reused bza_messages.m fail \
  POWER_FAIL=false PROGRAM_FAILS=false HOST_READS=false AXI_ERRORS=false REPLAY_CHECK=false \
  GC_ANY_MU=false GC_ONE_AT_A_TIME=true GC_PIN=false
run msg_grant_order bza_messages.m fail \
  POWER_FAIL=false PROGRAM_FAILS=false GC_REMAPS=false AXI_ERRORS=false REPLAY_CHECK=false GRANT_IN_ORDER=false
run pipe_no_patch bza_range_lock_pipe.m fail PATCH_AHEAD=false
run pipe_late_events bza_range_lock_pipe.m fail EVENTS_IN_STAGE2=false

# Collector erase safety against one shard
run gc_erase bza_gc_erase.m pass
run gc_erase_normal bza_gc_erase.m pass POWER_CUT=false COLLECTOR_RESET=false
run gc_erase_two_cuts bza_gc_erase.m pass MAX_CUTS=2

# Collector variants that must show the counterexamples listed in the README
run gc_no_head_check bza_gc_erase.m fail HEAD_CHECK=false
run gc_no_floor bza_gc_erase.m fail FLOOR=false
run gc_entry_before_floor bza_gc_erase.m fail FLOOR_BEFORE_ENTRY=false
run gc_snapshot_at_finish bza_gc_erase.m fail SNAPSHOT_AT_ZERO=false COLLECTOR_RESET=false RESERVE=1
run gc_no_read_fence bza_gc_erase.m fail READ_FENCE=false
run gc_balance_exact bza_gc_erase.m fail BALANCE_SURPLUS_OK=false

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
