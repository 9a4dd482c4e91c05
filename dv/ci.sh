#!/usr/bin/env bash
# Runs every CI stage, keeps going after a failure, and closes with one
# summary line of the test runners' results
set -u
build=${BUILD:-build}
mkdir -p "$build/ci"
status=0
stages=(lint elab unit-test test coverage formal mutants)

for stage in "${stages[@]}"; do
  log=$build/ci/$stage.log
  start=$SECONDS
  if make --no-print-directory "$stage" > "$log" 2>&1; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  echo "$stage: $result ($((SECONDS - start)) s)"
  [ "$result" = FAIL ] && tail -n 15 "$log" | sed 's/^/    /'
done

# Closing lines of the runners
for stage in unit-test test; do
  grep -E '^(PASS|FAIL|KNOWN) ' "$build/ci/$stage.log" | sed "s/^/$stage: /"
done
grep -E '^(coverage|mutants):' "$build/ci/coverage.log" "$build/ci/mutants.log" | sed 's/^[^:]*://'
dv/ci_summary.sh "$build/ci/unit-test.log" "$build/ci/test.log" || status=1
exit $status
