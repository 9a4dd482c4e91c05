#!/bin/bash
# Top-level test runner, called as dv/run_tests.sh <build folder> [test name pattern]
set -u

build=${1:-build/tb}
pattern=${2:-.}
jobs=${TEST_JOBS:-${JOBS:-2}}
sizes=${TEST_SIZES:-full small}
gen=$build/gen/mel_gen
cases=tests/cases
seed_list=${SEED_LIST:-$cases/seeds.txt}
known=dv/known_failures.txt
test_set=${TEST_SET:-all}
case $test_set in
  all | ci) ;;
  *) echo "FAIL test set $test_set unknown, all or ci expected"; exit 1 ;;
esac

# Full-size build, and the 8 + 2 coverage build with its coverage data
declare -A sim_of work_of
sim_of[full]=$build/full/Vmel_tb_top
work_of[full]=$build/run
sim_of[small]=${SMALL_SIM:-$(dirname "$build")/cov/sim/Vmel_tb_top}
work_of[small]=${SMALL_WORK:-$(dirname "$build")/cov/run}

# Tests that run on the 8 + 2 coverage build only. Directed cases are folded
# onto it (double column d on d mod 8, strip group g on g mod 2) and must not
# put two sources on one, seeded random traffic of absent sources is dropped,
# and scripted tests are drawn for that size.
SMALL_TESTS="
corner_drop_order corner_edges corner_full_buffer corner_loss_switch corner_strip_edge
corner_switch_open self_mask_switch
lossfree_1 lossfree_2 cmderr_1 cmderr_2 knobs_short_latency knobs_four_lanes
self_validation_3 slices_3 lossfree_fine_1
tmr_scrub lane_changes lane_changes_2 cmd_errors_detail noepoch_runs runs_two_kinds
runs_three_kinds runs_full_slices ts_reset_pending pairs_full_queue service_defer
service_overlap service_defer_never service_defer_zero compensation_writes cmd_slips
cmd_slips_2 truncation_counters
release_lock_edge slices_lane_flip runs_tag_wrap order_self_validate self_pulses_ts_reset
status_epoch_wrap status_release_edge service_lane_changes switch_lead_edges
register_ignored_accesses old_claim_released
gap_switch gap_switch_backlog gap_ts_reset gap_ts_reset_backlog gap_window_write gap_window_write_backlog gap_mask_write
gap_mask_write_backlog gap_validate_old_only gap_validate_old_only_backlog gap_status_read gap_status_read_backlog gap_request_before gap_request_after
self_claim_released validate_release_edge
reject_in_hold reject_drain_backed_up reject_sweep_fire reject_sweep_start reject_busy_run_tag
reject_lost_tag reject_sent_tag reject_tag_twice reject_refused_tag reject_self_number
reject_truncated reject_loss_words reject_with_runs reject_epoch_switch reject_release
reject_switch_end_of_epoch reject_ts_reset reject_table_full reject_service_frame
reject_crc_error reject_bad_bits l2_hold_write
hot_limit_edge hot_spread_boundary hot_boundary_sweep_1 hot_boundary_sweep_15 hot_restart_sweep_1
hot_restart_sweep_15 hot_interval_clamp hot_limit_zero hot_counter_select hot_strip_group_access
hot_gap_sweep hot_gap_sweep_backlog hot_gap_sweep_backlog_2 hot_gap_sweep_stall hot_read_clear
hot_clear_locked hot_and_mask hot_old_epoch_window hot_ts_reset hot_reset_mid_interval
fine_offset_extremes fine_window_edges fine_margin_ends fine_dfe_zero fine_ts_reset_old_hit
fine_locked_writes fine_bank_readback fine_strip_group_access fine_hot_and_offset_bits
fine_switch_offsets fine_switch_enable_on fine_switch_enable_off fine_release_old_hits
fine_triggerless_switch fine_triggerless_ts_reset fine_validated_switch fine_validated_ts_reset
triggerless_late_bound triggerless_newly_live
fine_dfe_zero_accept fine_margin_slice_order
fine_mode_off_release fine_short_last_slice fine_off_release_tie fine_off_release_arrival
slice_complete_on_switch slice_complete_after_switch_fine slice_complete_on_ts_reset
slice_complete_on_ts_reset_fine
free_order_triggerless free_order_validated free_order_strip
stale_index_switch stale_index_ts_reset stale_index_strip stale_index_late
stale_index_release_ts_reset stale_index_release_switch stale_index_release_late
stall_half_range far_record_expiry release_after_far_stall release_long_after_fe_wait
far_window_late_hit far_window_far_hit
"

# Load runs and pools that only make test-full runs, because CI cannot wait
# for them. TEST_SET=ci leaves them out and names them at the end.
LONG_TESTS="
fullload_2 fullload_2_3 fullload_2_4 fullload_2_5 fullload_2_6 fullload_2_7 fullload_2_8
fullload_reject fullload_reject_1 reconfig_1 fullload_hot
"
left_out=()

size_of() {
  if [[ " ${SMALL_TESTS//$'\n'/ } " == *" $1 "* ]]; then echo small; else echo full; fi
}

# Selected when the name or one of its pools matches, the build is part of
# this run and the test set holds it
wanted() {
  local name=$1 pool selected=0
  [[ $name =~ $pattern ]] && selected=1
  for pool in ${2:-}; do
    [[ $pool =~ $pattern ]] && selected=1
  done
  [ "$selected" = 1 ] && [[ " $sizes " == *" $(size_of "$name") "* ]] || return 1
  if [ "$test_set" = ci ] && [[ " ${LONG_TESTS//$'\n'/ } " == *" $name "* ]]; then
    left_out+=("$name")
    return 1
  fi
}

for size in $sizes; do
  mkdir -p "${work_of[$size]}"
  rm -f "${work_of[$size]}"/*.result "${work_of[$size]}"/*.latency "${work_of[$size]}"/*.dat \
    "${work_of[$size]}"/*.times
done

names=()
seeds=()
stims=()
setup_failed=()

add() {
  names+=("$1")
  seeds+=("$2")
  stims+=("$3")
}

cut_stim() {
  awk '($1 == "P" && $3 >= 8) || ($1 == "S" && $3 >= 2) { next } { print }' "$1" > "$2"
}

fold_stim() {
  awk 'NR == FNR {
         if ($1 == "P" && !($3 in dc)) { dc[$3] = 1; if (++dc_used[$3 % 8] > 1) clash = 1 }
         if ($1 == "S" && !($3 in sg)) { sg[$3] = 1; if (++sg_used[$3 % 2] > 1) clash = 1 }
         next
       }
       clash { exit 1 }
       $1 == "P" { $3 = $3 % 8 }
       $1 == "S" { $3 = $3 % 2 }
       { print }' "$1" "$1" > "$2"
}

# pooled <name> <least validations> <least in-window hits> <run>...: one more
# result, the loss and latency of the full-size runs taken together. The pool
# fails unless every one of its runs took part.
pools=()
declare -A pool_limits pool_members pool_runs
pooled() {
  pools+=("$1")
  pool_limits[$1]="$2 $3"
  pool_members[$1]="${*:4}"
}

pool_of() {
  local pool
  for pool in "${pools[@]}"; do
    [[ " ${pool_members[$pool]} " == *" $1 "* ]] && echo "$pool"
  done
}

pooled fullload_2 1100 34000 fullload_2_{1..8}

# The first two of those runs are the load measurement of CI, with the least
# sample sizes of the eight scaled down to two runs
pooled fullload_2_pair 275 8500 fullload_2_1 fullload_2_2

# The fine-time load runs only from its own seed list (make load-fine)
grep -q '^fullload_fine_' "$seed_list" && pooled fullload_fine 1100 34000 fullload_fine_{1..8}

# generated <name> <profile> <seed> <setting lines> [generator options]
generated() {
  local name=$1 profile=$2 seed=$3 settings=$4 run_pools pool size
  shift 4
  run_pools=$(pool_of "$name")
  wanted "$name" "$run_pools" || return 0
  size=$(size_of "$name")
  local stim=${work_of[$size]}/$name.stim
  if ! "$gen" --profile "$profile" --seed "$seed" "$@" > "$stim.gen"; then
    setup_failed+=("$name")
    return
  fi
  [ -n "$settings" ] && printf '%b\n' "$settings" >> "$stim.gen"
  if [ "$size" = small ]; then cut_stim "$stim.gen" "$stim"; else mv "$stim.gen" "$stim"; fi
  for pool in $run_pools; do
    pool_runs[$pool]+=" $name"
  done
  add "$name" "$seed" "$stim"
}

# Directed cases
for stim in "$cases"/*.stim; do
  name=$(basename "$stim" .stim)
  wanted "$name" || continue
  if [ "$(size_of "$name")" = small ]; then
    if ! fold_stim "$stim" "${work_of[small]}/$name.stim"; then
      setup_failed+=("$name")
      continue
    fi
    stim=${work_of[small]}/$name.stim
  fi
  add "$name" 1 "$stim"
done

# Seeded random tests
while read -r name profile seed options; do
  [ -z "$name" ] || [[ $name == \#* ]] && continue
  # shellcheck disable=SC2086
  generated "$name" "$profile" "$seed" "" $options
done < "$seed_list"

# Stated load with a 5 us L2_HOLD and 30 % of the VALIDATEs rejected. The
# pool reports the latency of the kept events with the hold and checks their loss.
pooled fullload_reject 170 5400 fullload_reject_1
generated fullload_reject_1 fullload 31 "" --ticks 800000 --l2-hold 1667 --reject-percent 30

# Loss-free traffic at a higher validation rate
generated lossfree_dense_21 lossfree 21 "" --validate-khz 100 --ticks 100000

# Backpressure from stalled serializers
generated lossfree_stall_11 lossfree 11 "CFG lanes_stall 40" --ticks 100000
generated four_lanes_stall_12 knobs 12 "CFG lanes_stall 24\nCFG lane_skew 7" \
  --lanes 4 --rate 5 --ticks 100000

# scripted <name> <scenario> <seed>: directed stimulus from dv/tb/mel_stim.py
scripted() {
  local name=$1 scenario=$2 seed=$3 size options=()
  wanted "$name" || return 0
  size=$(size_of "$name")
  [ "$size" = small ] && options=(--dc 8 --sg 2)
  local stim=${work_of[$size]}/$name.stim
  if ! python3 dv/tb/mel_stim.py "$scenario" "$seed" "${options[@]}" > "$stim"; then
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
scripted switch_window_past_end window_past_end 1
scripted release_lock_edge release_lock_edge 1
scripted slices_lane_flip slices_lane_flip 1
scripted runs_tag_wrap runs_tag_wrap 1
scripted order_self_validate order_self_validate 1
scripted self_pulses_ts_reset self_pulses_ts_reset 1
scripted status_epoch_wrap epoch_wrap 1
scripted status_release_edge release_status 1
scripted service_lane_changes svc_lanes 1
scripted switch_lead_edges switch_lead 1
scripted register_ignored_accesses ignored_accesses 1
scripted old_claim_released old_claim_released 1
scripted gap_switch gap_switch 1
scripted gap_switch_backlog gap_switch_backlog 1
scripted gap_ts_reset gap_ts_reset 1
scripted gap_ts_reset_backlog gap_ts_reset_backlog 1
scripted gap_window_write gap_window_write 1
scripted gap_window_write_backlog gap_window_write_backlog 1
scripted gap_mask_write gap_mask_write 1
scripted gap_mask_write_backlog gap_mask_write_backlog 1
scripted gap_validate_old_only gap_validate_old_only 1
scripted gap_validate_old_only_backlog gap_validate_old_only_backlog 1
scripted gap_status_read gap_status_read 1
scripted gap_status_read_backlog gap_status_read_backlog 1
scripted gap_request_before gap_request_before 1
scripted gap_request_after gap_request_after 1
scripted self_claim_released self_claim_released 1
scripted validate_release_edge validate_release_edge 1
scripted reject_in_hold reject_in_hold 1
scripted reject_drain_backed_up reject_drain_backed_up 1
scripted reject_sweep_fire reject_sweep_fire 1
scripted reject_sweep_start reject_sweep_start 1
scripted reject_busy_run_tag reject_busy_run_tag 1
scripted reject_lost_tag reject_lost_tag 1
scripted reject_sent_tag reject_sent_tag 1
scripted reject_tag_twice reject_tag_twice 1
scripted reject_refused_tag reject_refused_tag 1
scripted reject_self_number reject_self_number 1
scripted reject_truncated reject_truncated 1
scripted reject_loss_words reject_loss_words 1
scripted reject_with_runs reject_with_runs 1
scripted reject_epoch_switch reject_epoch_switch 1
scripted reject_release reject_release 1
scripted reject_switch_end_of_epoch reject_switch_end_of_epoch 1
scripted reject_ts_reset reject_ts_reset 1
scripted reject_table_full reject_table_full 1
scripted reject_service_frame reject_service_frame 1
scripted reject_crc_error reject_crc_error 1
scripted reject_bad_bits reject_bad_bits 1
scripted l2_hold_write l2_hold_write 1
scripted hot_limit_edge hot_limit_edge 1
scripted hot_spread_boundary hot_spread_boundary 1
scripted hot_boundary_sweep_1 hot_boundary_sweep_1 1
scripted hot_boundary_sweep_15 hot_boundary_sweep_15 1
scripted hot_restart_sweep_1 hot_restart_sweep_1 1
scripted hot_restart_sweep_15 hot_restart_sweep_15 1
scripted hot_interval_clamp hot_interval_clamp 1
scripted hot_limit_zero hot_limit_zero 1
scripted hot_counter_select hot_counter_select 1
scripted hot_strip_group_access hot_strip_group_access 1
scripted hot_gap_sweep hot_gap_sweep 1
scripted hot_gap_sweep_backlog hot_gap_sweep_backlog 1
scripted hot_gap_sweep_backlog_2 hot_gap_sweep_backlog 2
scripted hot_gap_sweep_stall hot_gap_sweep_stall 3
scripted hot_read_clear hot_read_clear 1
scripted hot_clear_locked hot_clear_locked 1
scripted hot_and_mask hot_and_mask 1
scripted hot_old_epoch_window hot_old_epoch_window 1
scripted hot_ts_reset hot_ts_reset 1
scripted hot_reset_mid_interval hot_reset_mid_interval 1
scripted fine_offset_extremes fine_offset_extremes 1
scripted fine_window_edges fine_window_edges 1
scripted fine_margin_ends fine_margin_ends 1
scripted fine_dfe_zero fine_dfe_zero 1
scripted fine_ts_reset_old_hit fine_ts_reset_old_hit 1
scripted fine_locked_writes fine_locked_writes 1
scripted fine_bank_readback fine_bank_readback 1
scripted fine_strip_group_access fine_strip_group_access 1
scripted fine_hot_and_offset_bits fine_hot_and_offset_bits 1
scripted fine_switch_offsets fine_switch_offsets 1
scripted fine_switch_enable_on fine_switch_enable_on 1
scripted fine_switch_enable_off fine_switch_enable_off 1
scripted fine_release_old_hits fine_release_old_hits 1
scripted fine_triggerless_switch fine_triggerless_switch 1
scripted fine_triggerless_ts_reset fine_triggerless_ts_reset 1
scripted fine_validated_switch fine_validated_switch 1
scripted fine_validated_ts_reset fine_validated_ts_reset 1
scripted triggerless_late_bound fine_triggerless_late_bound 1
scripted triggerless_newly_live fine_triggerless_newly_live 1
scripted fine_dfe_zero_accept fine_dfe_zero_accept 1
scripted fine_margin_slice_order fine_margin_slice_order 1
scripted fine_mode_off_release fine_mode_off_release 1
scripted fine_off_release_tie fine_off_release_tie 1
scripted fine_off_release_arrival fine_off_release_arrival 1
scripted slice_complete_on_switch slice_complete_on_switch 1
scripted slice_complete_after_switch_fine slice_complete_after_switch_fine 1
scripted slice_complete_on_ts_reset slice_complete_on_ts_reset 1
scripted slice_complete_on_ts_reset_fine slice_complete_on_ts_reset_fine 1
scripted fine_short_last_slice fine_short_last_slice 1
scripted free_order_triggerless free_order_triggerless 1
scripted free_order_validated free_order_validated 1
scripted free_order_strip free_order_strip 1
scripted stale_index_switch stale_index_switch 1
scripted stale_index_ts_reset stale_index_ts_reset 1
scripted stale_index_strip stale_index_strip 1
scripted stale_index_late stale_index_late 1
scripted stale_index_release_ts_reset stale_index_release_ts_reset 1
scripted stale_index_release_switch stale_index_release_switch 1
scripted stale_index_release_late stale_index_release_late 1
scripted stall_half_range stall_half_range 1
scripted far_record_expiry far_record_expiry 1
scripted release_after_far_stall release_after_far_stall 1
scripted release_long_after_fe_wait release_long_after_fe_wait 1
scripted far_window_late_hit far_window_late_hit 1
scripted far_window_far_hit far_window_far_hit 1

# Reset alone: a quiet line, a reset, and a register read right after it
if wanted reset_alone; then
  stim=${work_of[$(size_of reset_alone)]}/reset_alone.stim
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

# CPU seconds, user and system, of the finished children of the shell that
# wrote the output of times to the file. A command substitution is a new shell
# with no children yet, so times itself must not run in one.
children_cpu() {
  awk 'NR == 2 { split($1, user, "m"); split($2, kernel, "m")
                 printf "%d\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' "$1"
}

# run <index>: one simulation, its result line goes to <name>.result
run() {
  local name=${names[$1]} seed=${seeds[$1]} stim=${stims[$1]}
  local size extra=()
  size=$(size_of "$name")
  local sim=${sim_of[$size]} work=${work_of[$size]}
  local log=$work/$name.log
  local start=$SECONDS cpu_start
  times > "$work/$name.times"
  cpu_start=$(children_cpu "$work/$name.times")
  [ "$size" = small ] && extra+=(+verilator+coverage+file+"$work/$name.dat")
  [[ " ${pool_runs[*]} " == *" $name "* ]] && extra+=(+latency_file="$work/$name.latency")
  # Fifteen CPU minutes, and four more seconds for every thousand stimulus
  # ticks. The limit counts CPU time because a busy shared machine stretched
  # full-load runs past a wall-clock limit, and at 2 s per thousand ticks a
  # full-load run there needed more. Three times as much wall time stops a
  # run that waits without working.
  local limit
  limit=$((900 + $(awk '$1 == "END" { print $2 }' "$stim" | tail -1) / 250))
  (
    ulimit -S -t "$limit"
    exec timeout $((3 * limit)) "$sim" +name="$name" +seed="$seed" +stim="$stim" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" "${extra[@]}"
  ) > "$log" 2>&1
  local status=$?
  local result
  result=$(grep -m1 -E '^(PASS|FAIL) ' "$log")
  if [ -z "$result" ]; then
    local reason
    case $status in
      124) reason="wall-clock limit of $((3 * limit)) s reached" ;;
      152) reason="CPU limit of $limit s reached" ;;
      *) reason=$(grep -m1 -E '%Error|%Fatal|Assertion' "$log" || echo "no result, exit status $status") ;;
    esac
    result="FAIL $name seed=$seed $reason"
  elif [ $status -ne 0 ] && [[ $result == PASS* ]]; then
    result="FAIL $name seed=$seed exit status $status after PASS"
  fi
  local cpu
  times > "$work/$name.times"
  cpu=$(($(children_cpu "$work/$name.times") - cpu_start))
  echo "$result ($((SECONDS - start))s, CPU ${cpu}s)" | tee "$work/$name.result"
}

# Longest first, going by the END tick, so the two job slots finish together
order=$(for index in "${!names[@]}"; do
  echo "$(awk '$1 == "END" { print $2 }' "${stims[$index]}" | tail -1) $index"
done | sort -rn | awk '{ print $2 }')

for size in $sizes; do
  if [ ! -x "${sim_of[$size]}" ]; then
    for name in "${names[@]}"; do
      [ "$(size_of "$name")" = "$size" ] && echo "FAIL $name no simulation ${sim_of[$size]}" &&
        echo "FAIL $name no simulation" > "${work_of[$size]}/$name.result"
    done
  fi
done

for index in $order; do
  [ -x "${sim_of[$(size_of "${names[$index]}")]}" ] || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run "$index" &
done
wait

# Pooled load measurements, each counted as one more test
for pool in "${pools[@]}"; do
  wanted "$pool" || continue
  read -r least_validations least_hits <<< "${pool_limits[$pool]}"
  read -r -a members <<< "${pool_members[$pool]}"
  files=()
  for name in ${pool_runs[$pool]:-}; do
    files+=("${work_of[full]}/$name.latency")
  done
  python3 dv/pool_load.py --name "$pool" --runs "${#members[@]}" --min-validations "$least_validations" \
    --min-hits "$least_hits" "${files[@]}" | tee "${work_of[full]}/$pool.result"
  names+=("$pool")
done

# Summary
passed=0
failed=0
known_failed=0
failures=("${setup_failed[@]}")
for name in "${names[@]}"; do
  result=${work_of[full]}/$name.result
  [ "$(size_of "$name")" = small ] && result=${work_of[small]}/$name.result
  if grep -q '^PASS ' "$result" 2>/dev/null; then
    passed=$((passed + 1))
  elif grep -qE "^$name([[:space:]]|$)" "$known"; then
    known_failed=$((known_failed + 1))
  else
    failures+=("$name")
  fi
done
failed=${#failures[@]}
[ ${#left_out[@]} -gt 0 ] && echo "left to make test-full: ${left_out[*]}"
echo "$known_failed known failures"
[ "$failed" -gt 0 ] && echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
