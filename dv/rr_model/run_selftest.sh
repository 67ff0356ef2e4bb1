#!/usr/bin/env bash
# Build and run the reference decoder's and the job-flow model's self-tests

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$root/build/rr_model_selftest}
mkdir -p "$build"
status=0
echo "building the model self-tests in $build"
${CXX:-g++} -std=c++17 -O2 -Wall -Wextra -o "$build/ldpc_selftest" \
  "$root/dv/rr_model/ldpc_ref.cpp" "$root/dv/rr_model/ldpc_selftest.cpp" || status=1
${CXX:-g++} -std=c++17 -O2 -Wall -Wextra -o "$build/model_selftest" \
  "$root/dv/rr_model/ldpc_ref.cpp" "$root/dv/rr_model/rr_ref_model.cpp" "$root/dv/rr_model/model_selftest.cpp" || status=1
if [ $status -ne 0 ]; then
  echo "0 passed, 2 failed"
  exit 1
fi
passed=0
echo "reference decoder self-test"
"$build/ldpc_selftest" && passed=$((passed + 1))
echo "job-flow model self-test"
"$build/model_selftest" && passed=$((passed + 1))
echo "$passed passed, $((2 - passed)) failed"
[ $passed -eq 2 ]
