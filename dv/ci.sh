#!/usr/bin/env bash
# Runs every CI stage, keeps going after a failure, and closes with one
# summary line of the test runners' results
set -u
build=${BUILD:-build}
logs=$build/ci
cores=${JOBS:-$(nproc)}
[ "$cores" -ge 1 ] 2> /dev/null || cores=1
stages=(lint elab unit-test test coverage formal mutants)
mkdir -p "$logs"
for stage in prepare "${stages[@]}"; do
  rm -f "$logs/$stage.log" "$logs/$stage.result" "$logs/$stage.cpu"
done

# run_stage <stage> <jobs>: one make target with its own log and result file.
# The test stage runs the full-size tests but the long load runs, the
# coverage stage the 8 + 2 share.
run_stage() {
  local stage=$1 jobs=$2 start=$SECONDS result target=$1 options=()
  case $stage in
    test) target=test-ci ;;
    mutants) target=mutants-ci ;;
    formal) options=(-j "$jobs") ;;
  esac
  # The second line of times is the CPU time of everything the stage ran
  if (
    make --no-print-directory "${options[@]}" JOBS="$jobs" "$target" > "$logs/$stage.log" 2>&1
    code=$?
    times > "$logs/$stage.cpu"
    exit $code
  ); then
    result=PASS
  else
    result=FAIL
  fi
  read -r user system < <(tail -n 1 "$logs/$stage.cpu")
  echo "$stage: $result ($((SECONDS - start)) s, JOBS=$jobs, CPU $user user $system system)" \
    > "$logs/$stage.result"
}

# stream <jobs> <stage>...: stages one after the other
stream() {
  local jobs=$1 stage
  shift
  for stage in "$@"; do
    run_stage "$stage" "$jobs"
  done
}

# The generator and the model library are shared by the test, coverage and
# mutant stages, so they are built once here, before those stages start side
# by side.
start=$SECONDS
if make --no-print-directory JOBS="$cores" tb-gen tb-model > "$logs/prepare.log" 2>&1; then
  echo "prepare: PASS ($((SECONDS - start)) s)"
else
  echo "prepare: FAIL ($((SECONDS - start)) s)"
  tail -n 15 "$logs/prepare.log" | sed 's/^/    /'
  for stage in test coverage mutants; do
    echo "$stage: FAIL (not run, the generator or model did not build)" > "$logs/$stage.result"
  done
  stream "$cores" lint elab unit-test formal
fi

# Stages side by side, each in its own build folder. Formal tasks have
# wall-clock time-outs and a k-induction task runs two solvers, so on a small
# machine formal shares the cores only with the short stages. The test stage
# starts as soon as formal is done, beside the rest of the short stages, and
# the mutant stage waits for both.
if [ ! -f "$logs/test.result" ]; then
  if [ "$cores" -ge 6 ]; then
    stream 1 lint elab unit-test &
    stream $((cores / 2)) test &
    stream 2 coverage &
    stream $((cores / 4)) formal &
    stream $((cores / 4)) mutants &
    wait
  else
    {
      run_stage formal 1
      run_stage test "$cores"
    } &
    {
      stream $((cores > 2 ? cores - 2 : 1)) lint elab unit-test coverage
      until [ -f "$logs/formal.result" ]; do sleep 5; done
      run_stage mutants $((cores > 1 ? cores / 2 : 1))
    } &
    wait
  fi
fi

# Results in stage order, with the end of the log of every failed stage
echo "stages done in $((SECONDS - start)) s on $cores cores"
status=0
for stage in "${stages[@]}"; do
  result=$(cat "$logs/$stage.result" 2> /dev/null || echo "$stage: FAIL (no result)")
  echo "$result"
  if [[ $result != "$stage: PASS"* ]]; then
    status=1
    [ -f "$logs/$stage.log" ] && tail -n 15 "$logs/$stage.log" | sed 's/^/    /'
  fi
done

# Closing lines of the runners
for stage in unit-test test coverage; do
  grep -hE '^(PASS|FAIL|KNOWN) ' "$logs/$stage.log" 2> /dev/null | sed "s/^/$stage: /"
done
grep -hE '^(coverage|cover points|mutants):' "$logs/coverage.log" "$logs/mutants.log" 2> /dev/null
dv/ci_summary.sh "$logs/unit-test.log" "$logs/test.log" "$logs/coverage.log" || status=1
exit $status
