#!/bin/sh
# Run one SymbiYosys task and pass it only on a PASS status
# usage: formal/run_sby.sh <sby file> <task> <work directory>
set -u

sby_file=$1
task=$2
workdir=$3

cd "$(dirname "$sby_file")" || exit 1
sby -f -d "$workdir" "$(basename "$sby_file")" "$task"
rc=$?

# A failed, undecided, timed-out or crashed run never leaves a PASS file, and
# a missing log counts as a failure too.
if [ "$rc" -ne 0 ] || [ ! -f "$workdir/PASS" ] || [ ! -f "$workdir/logfile.txt" ]; then
  status=$(ls "$workdir" 2>/dev/null | grep -E '^(FAIL|UNKNOWN|TIMEOUT|ERROR|CANCELLED)$' || echo "no status")
  echo "formal: $task FAILED ($status, sby exit code $rc), see $workdir/logfile.txt" >&2
  exit 1
fi

elapsed=$(sed -n 's/.*summary: Elapsed clock time \[H:MM:SS (secs)\]: .* (\([0-9]*\))$/\1/p' \
  "$workdir/logfile.txt")
echo "formal: $task PASS in ${elapsed:-?} s"
