#!/usr/bin/env bash
# Build and run the reference model's self-test

set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/gc_model_selftest}
mkdir -p "$build"
echo "building the model self-test in $build"
${CXX:-g++} -std=c++17 -O1 -Wall -Wextra -I"$root/dv/gc_tb" -o "$build/model_selftest" \
  "$root/dv/gc_model/gc_ref_model.cpp" "$root/dv/gc_model/selftest/model_selftest.cpp"
"$build/model_selftest"
