#!/usr/bin/env bash
# Adds up the closing "N passed, M failed" lines of the test runners' logs
set -u
passed=0
failed=0
status=0
for log in "$@"; do
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [ -z "$line" ]; then
    echo "no result line in $log" >&2
    status=1
    continue
  fi
  read -r p _ f _ <<<"${line//,/}"
  passed=$((passed + p))
  failed=$((failed + f))
done
[ "$failed" -gt 0 ] && status=1
echo "tests: $passed passed, $failed failed"
exit $status
