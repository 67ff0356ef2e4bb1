#!/bin/sh
# Simulator build for the mutant runner

# Record a failed build
# The runner tells a build failure from a failing test by this record, because
# the test scripts exit 1 for both and each simulator prints its own errors.
$MUTANT_VERILATE "$@"
status=$?
[ $status -eq 0 ] || echo "build exited with $status" >>"$MUTANT_BUILD_RECORD"
exit $status
