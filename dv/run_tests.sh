#!/bin/bash
# Top-level test runner, called as dv/run_tests.sh <build folder> [test name pattern]
set -u

build=${1:-build/tb}
pattern=${2:-.}
jobs=${TEST_JOBS:-${JOBS:-2}}
sim=$build/full/Vmel_tb_top
gen=$build/gen/mel_gen
cases=dv/tests/cases
seed_list=${SEED_LIST:-$cases/seeds.txt}
known=dv/tests/known_failures.txt
work=$build/run
mkdir -p "$work"
rm -f "$work"/*.result

names=()
seeds=()
stims=()
setup_failed=()

add() {
  names+=("$1")
  seeds+=("$2")
  stims+=("$3")
}

# generated <name> <profile> <seed> <setting lines> [generator options]
generated() {
  local name=$1 profile=$2 seed=$3 settings=$4
  shift 4
  [[ $name =~ $pattern ]] || return 0
  local stim=$work/$name.stim
  if ! "$gen" --profile "$profile" --seed "$seed" "$@" > "$stim"; then
    setup_failed+=("$name")
    return
  fi
  [ -n "$settings" ] && printf '%b\n' "$settings" >> "$stim"
  add "$name" "$seed" "$stim"
}

# Directed cases
for stim in "$cases"/*.stim; do
  name=$(basename "$stim" .stim)
  [[ $name =~ $pattern ]] && add "$name" 1 "$stim"
done

# Seeded random tests
while read -r name profile seed options; do
  [ -z "$name" ] || [[ $name == \#* ]] && continue
  # shellcheck disable=SC2086
  generated "$name" "$profile" "$seed" "" $options
done < "$seed_list"

# Loss-free traffic at a higher validation rate
generated lossfree_dense_21 lossfree 21 "" --validate-khz 100 --ticks 100000

# Backpressure from stalled serializers
generated lossfree_stall_11 lossfree 11 "CFG lanes_stall 40" --ticks 100000
generated four_lanes_stall_12 knobs 12 "CFG lanes_stall 24\nCFG lane_skew 7" \
  --lanes 4 --rate 5 --ticks 100000

# scripted <name> <scenario> <seed>: directed stimulus from dv/tb/mel_stim.py
scripted() {
  local name=$1 scenario=$2 seed=$3
  [[ $name =~ $pattern ]] || return 0
  local stim=$work/$name.stim
  if ! python3 dv/tb/mel_stim.py "$scenario" "$seed" > "$stim"; then
    setup_failed+=("$name")
    return
  fi
  add "$name" "$seed" "$stim"
}

scripted tmr_scrub tmr 1
scripted monitor_service monitor 1
scripted registers_map registers 1
scripted lane_changes lanes 1
scripted lane_changes_2 lanes 2
scripted cmd_errors_detail cmd_errors 1
scripted hang_watchdog hang 1
scripted order_compensation order 1
scripted noepoch_runs noepoch 1
scripted runs_two_kinds runs 1
scripted runs_three_kinds runs_three 1
scripted runs_full_slices runs_slices 1
scripted ts_reset_pending ts_reset 1
scripted pairs_full_queue pairs 1
scripted service_defer defer 1
scripted service_overlap svc_overlap 1
scripted service_defer_never defer_never 1
scripted service_defer_zero defer_zero 1
scripted service_interval_change svc_interval 1
scripted cmd_slips slip 1
scripted cmd_slips_2 slip 2
scripted mon_snapshot mon_snapshot 1
scripted compensation_writes compensation 1
scripted truncation_counters truncation 1
scripted open_clusters_counters open_clusters 1
scripted counter_select counter_select 1
scripted triggerless_first_switch triggerless_switch 1
scripted triggerless_first_ts_reset triggerless_ts_reset 1
scripted reset_mid_traffic reset_traffic 1
scripted ts_reset_first_tick ts_reset_edge 1
scripted mon_service_clear mon_service_clear 1
scripted mode_off_switch mode_off 1
scripted status_before_switch status_edge 1
scripted release_gap release_gap 1
scripted release_gap_ts_reset release_gap_ts_reset 1
scripted release_gap_backlog release_gap_backlog 1
scripted release_edge_hits release_edge 1

# Reset alone: a quiet line, a reset, and a register read right after it
if [[ reset_alone =~ $pattern ]]; then
  stim=$work/reset_alone.stim
  {
    echo "CFG drain 4000"
    for i in $(seq 0 23); do echo "F $((i * 16)) 173d"; done
    echo "R 1000 3"
    for i in $(seq 0 23); do echo "F $((1005 + i * 16)) 173d"; done
    echo "F 1389 5009"
    echo "END 1500"
  } > "$stim"
  add reset_alone 5 "$stim"
fi

# run <index>: one simulation, its result line goes to <name>.result
run() {
  local name=${names[$1]} seed=${seeds[$1]} stim=${stims[$1]}
  local log=$work/$name.log
  local start=$SECONDS
  # Fifteen minutes, and one more second for every thousand stimulus ticks
  local limit
  limit=$((900 + $(awk '$1 == "END" { print $2 }' "$stim" | tail -1) / 1000))
  timeout "$limit" "$sim" +name="$name" +seed="$seed" +stim="$stim" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" > "$log" 2>&1
  local status=$?
  local result
  result=$(grep -m1 -E '^(PASS|FAIL) ' "$log")
  if [ -z "$result" ]; then
    local reason
    reason=$(grep -m1 -E '%Error|%Fatal|Assertion' "$log" || echo "no result, exit status $status")
    result="FAIL $name seed=$seed $reason"
  elif [ $status -ne 0 ] && [[ $result == PASS* ]]; then
    result="FAIL $name seed=$seed exit status $status after PASS"
  fi
  echo "$result ($((SECONDS - start))s)" | tee "$work/$name.result"
}

# Longest first, going by the END tick, so the two job slots finish together
order=$(for index in "${!names[@]}"; do
  echo "$(awk '$1 == "END" { print $2 }' "${stims[$index]}" | tail -1) $index"
done | sort -rn | awk '{ print $2 }')

for index in $order; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run "$index" &
done
wait

# Summary
passed=0
failed=0
known_failed=0
failures=("${setup_failed[@]}")
for name in "${names[@]}"; do
  if grep -q '^PASS ' "$work/$name.result" 2>/dev/null; then
    passed=$((passed + 1))
  elif grep -qE "^$name([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
  else
    failures+=("$name")
  fi
done
failed=${#failures[@]}
echo "$known_failed known failures"
[ "$failed" -gt 0 ] && echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
