#!/usr/bin/env bash
# Runs the tests of the 8 + 2 coverage build and reports RTL line and branch
# coverage and the testbench's cover points
# Usage: dv/coverage.sh <coverage folder> <coverage simulation> <testbench build folder>
set -u
out=$1
sim=$2
tb=$3
status=0

TEST_SIZES=small SMALL_SIM=$sim SMALL_WORK=$out/run dv/run_tests.sh "$tb" || status=1

if ! ls "$out"/run/*.dat > /dev/null 2>&1; then
  echo "coverage: no coverage data in $out/run"
  exit 1
fi
verilator_coverage --write-info "$out/merged.info" "$out"/run/*.dat || exit 1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out"/run/*.dat > /dev/null || exit 1
python3 dv/coverage_report.py "$out/merged.info" "$out"/run/*.dat || status=1
exit $status
