#!/usr/bin/env bash
# Runs mutants from mutants.tsv, each in its own copy of the tree or all
# behind one selector (--schemata)
# Usage: dv/mutants/run.sh [--subset] [--schemata [--ci]] [--build-only] [id ...]
set -u

table=dv/mutants/mutants.tsv
listed=dv/mutants/survivors.txt
proofs=dv/mutants/proofs.txt
out=${MUTANT_BUILD:-build/mutants}
jobs=${JOBS:-2}
subset=0
schemata=0
ci_scope=0
build_only=0
proof_jobs=${PROOF_JOBS:-2}
ids=()
for arg in "$@"; do
  case $arg in
    --subset) subset=1 ;;
    --schemata) schemata=1 ;;
    --ci) ci_scope=1 ;;
    --build-only) build_only=1 ;;
    *) ids+=("$arg") ;;
  esac
done
mkdir -p "$out"
out=$(cd "$out" && pwd)

# The subset is a fixed list of rows (Mutants, Copies of their own), and every one of them
# must still be in the table
subset_list=dv/mutants/ci_subset.txt

if [ ${#ids[@]} -eq 0 ]; then
  if [ $subset -eq 1 ]; then
    mapfile -t ids < <(grep -v '^#' "$subset_list")
    absent=$(awk -F'\t' 'FNR == NR { if (FNR > 1) row[$1] = 1; next }
      !/^#/ && !($1 in row) { printf " %s", $1 }' "$table" "$subset_list")
    if [ ${#ids[@]} -eq 0 ] || [ -n "$absent" ]; then
      echo "mutants: the CI subset is empty or names rows not in the table:$absent"
      exit 1
    fi
  else
    mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
  fi
fi

# Unchanged modules come from ccache, so a mutant recompiles only the
# modules it touches. Without ccache every mutant compiles the whole
# testbench, which is slower but gives the same results.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_BASEDIR=$out CCACHE_NOHASHDIR=1
  ccache --zero-stats > /dev/null
else
  echo "mutants: ccache not found, every mutant compiles in full"
fi

# Small tests at the 8 + 2 size. Directed cases have few hits, so their
# sources are folded onto the small build; random traffic of absent sources
# is dropped instead, to avoid two hits on one pixel at one tick. Cases whose
# folded traffic would overflow or collide (corner_hit_cap and the
# compensation order test) are left out.
TOP_TESTS="corner_edges corner_full_buffer corner_late corner_same_tick corner_strip_edge
corner_switch_open corner_loss_switch corner_table_full corner_wrap corner_reset
corner_release_race corner_strip_order"
TOP_SEEDED="cmderr_1 fullload_1 self_validation_3 slices_3 monitor_fullload_1 triggerless_256"
TOP_SCRIPTED="release_lock_edge:release_lock_edge monitor_service:monitor registers_map:registers cmd_errors_detail:cmd_errors
tmr_scrub:tmr lane_changes:lanes noepoch_runs:noepoch truncation_counters:truncation
counter_select:counter_select runs_two_kinds:runs service_defer:defer
ts_reset_pending:ts_reset pairs_full_queue:pairs compensation_writes:compensation
cmd_slips:slip mon_snapshot:mon_snapshot
runs_three_kinds:runs_three runs_full_slices:runs_slices
service_overlap:svc_overlap service_defer_never:defer_never service_defer_zero:defer_zero
reject_in_hold:reject_in_hold reject_drain_backed_up:reject_drain_backed_up
reject_sweep_fire:reject_sweep_fire reject_sweep_start:reject_sweep_start
reject_busy_run_tag:reject_busy_run_tag reject_lost_tag:reject_lost_tag
reject_sent_tag:reject_sent_tag reject_tag_twice:reject_tag_twice
reject_refused_tag:reject_refused_tag reject_self_number:reject_self_number
reject_truncated:reject_truncated reject_loss_words:reject_loss_words
reject_with_runs:reject_with_runs reject_epoch_switch:reject_epoch_switch
reject_release:reject_release reject_switch_end_of_epoch:reject_switch_end_of_epoch
reject_ts_reset:reject_ts_reset reject_table_full:reject_table_full
reject_service_frame:reject_service_frame reject_crc_error:reject_crc_error
reject_bad_bits:reject_bad_bits l2_hold_write:l2_hold_write
hot_limit_edge:hot_limit_edge hot_spread_boundary:hot_spread_boundary
hot_boundary_sweep_1:hot_boundary_sweep_1 hot_boundary_sweep_15:hot_boundary_sweep_15
hot_restart_sweep_1:hot_restart_sweep_1 hot_restart_sweep_15:hot_restart_sweep_15
hot_interval_clamp:hot_interval_clamp hot_limit_zero:hot_limit_zero
hot_counter_select:hot_counter_select hot_strip_group_access:hot_strip_group_access
hot_gap_sweep:hot_gap_sweep hot_read_clear:hot_read_clear hot_clear_locked:hot_clear_locked
hot_and_mask:hot_and_mask hot_old_epoch_window:hot_old_epoch_window hot_ts_reset:hot_ts_reset
hot_reset_mid_interval:hot_reset_mid_interval
fine_offset_extremes:fine_offset_extremes fine_window_edges:fine_window_edges
fine_margin_ends:fine_margin_ends fine_dfe_zero:fine_dfe_zero
fine_ts_reset_old_hit:fine_ts_reset_old_hit fine_locked_writes:fine_locked_writes
fine_bank_readback:fine_bank_readback fine_strip_group_access:fine_strip_group_access
fine_hot_and_offset_bits:fine_hot_and_offset_bits fine_switch_offsets:fine_switch_offsets
fine_switch_enable_on:fine_switch_enable_on fine_switch_enable_off:fine_switch_enable_off
fine_release_old_hits:fine_release_old_hits
fine_triggerless_switch:fine_triggerless_switch
fine_triggerless_ts_reset:fine_triggerless_ts_reset
fine_validated_switch:fine_validated_switch
fine_validated_ts_reset:fine_validated_ts_reset
triggerless_late_bound:fine_triggerless_late_bound
triggerless_newly_live:fine_triggerless_newly_live
fine_short_last_slice:fine_short_last_slice
free_order_triggerless:free_order_triggerless free_order_validated:free_order_validated
free_order_strip:free_order_strip stale_index_switch:stale_index_switch
stale_index_ts_reset:stale_index_ts_reset stale_index_strip:stale_index_strip
stale_index_late:stale_index_late stall_half_range:stall_half_range
far_record_expiry:far_record_expiry
stale_index_release_ts_reset:stale_index_release_ts_reset
stale_index_release_late:stale_index_release_late
stale_index_release_switch:stale_index_release_switch
far_window_late_hit:far_window_late_hit far_window_far_hit:far_window_far_hit"
SUITE=$(for entry in $TOP_TESTS $TOP_SEEDED $TOP_SCRIPTED; do echo "${entry%%:*}"; done)
SUITE=$(echo $SUITE)

fold_stim() {
  awk '$1 == "P" { $3 = $3 % 8 } $1 == "S" { $3 = $3 % 2 } { print }' "$1" > "$2"
}

small_stim() {
  awk '($1 == "P" && $3 >= 8) || ($1 == "S" && $3 >= 2) { next } { print }' "$1" > "$2"
}

# Stimulus of every top-level test, written once from the unmutated tree
make_stimulus() {
  local stim=$out/stim entry name
  mkdir -p "$stim"
  for entry in $TOP_TESTS $TOP_SEEDED $TOP_SCRIPTED; do
    name=${entry%%:*}
    if [[ $entry == *:* ]]; then
      python3 dv/tb/mel_stim.py "${entry#*:}" 1 --dc 8 --sg 2 > "$stim/$name.full" || return 1
      fold_stim "$stim/$name.full" "$stim/$name.stim"
    elif [ -f "tests/cases/$name.stim" ]; then
      fold_stim "tests/cases/$name.stim" "$stim/$name.stim"
    else
      local profile seed options
      read -r _ profile seed options < <(awk -v n="$name" '$1 == n' tests/cases/seeds.txt)
      [ -n "${profile:-}" ] || return 1
      # shellcheck disable=SC2086
      build/tb/gen/mel_gen --profile "$profile" --seed "$seed" $options > "$stim/$name.full" || return 1
      small_stim "$stim/$name.full" "$stim/$name.stim"
    fi
  done
}

# run_test <copy> <test> [selector]: prints pass, fail, timeout or error. A
# wall-clock time-out is no kill, the testbench's own cycle watchdog is. A
# run fails only on the testbench's FAIL line or a failed assertion, so a
# simulator crash is an error and not a kill.
run_test() {
  local dir=$1 name=$2 selector=${3:-} status log
  local select_args=() unit_args=()
  mkdir -p "$dir/run"
  log=$dir/run/$name.log
  if [ -n "$selector" ]; then
    log=$dir/run/M$selector-$name.log
    select_args=("+mutant=$selector")
    unit_args=("UNIT_PLUSARGS=+mutant=$selector" "UNIT_LOGS=run/unit-M$selector")
    [ "$selector" != 0 ] && unit_args+=("UNIT_STOP=1")
  fi
  if [ "$name" = unit_match_buffer ]; then
    make -C "$dir" --no-print-directory unit-test BUILD=build JOBS=1 "${unit_args[@]}" > "$log" 2>&1
    status=$?
    if grep -q '^FAIL ' "$log"; then
      echo fail
    elif [ $status -eq 0 ] && grep -q ' passed, 0 failed' "$log"; then
      echo pass
    else
      echo error
    fi
    return
  fi
  timeout 600 "$dir/build/tb/mutant/Vmel_tb_top" +name="$name" +seed=1 +stim="$out/stim/$name.stim" \
    +verilator+rand+reset+2 +verilator+seed+1 "${select_args[@]}" > "$log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo timeout
  elif [ $status -eq 0 ] && grep -q '^PASS ' "$log"; then
    echo pass
  elif grep -q -e '^FAIL ' -e ' Assertion failed in ' "$log"; then
    echo fail
  else
    echo error
  fi
}

# row_tests <test> <file>: the tests a row runs. A named test runs alone. A
# row without one, or listed as a survivor, runs the whole suite, the unit
# tests first for the match core.
row_tests() {
  case $1 in
    -|survived*)
      [[ $2 == rtl/mel_match_buffer.sv ]] && echo unit_match_buffer
      echo $SUITE
      ;;
    *) echo "$1" ;;
  esac
}

# first_failure <copy> <selector> <test>...: runs the tests in order until
# one does not pass, and prints its result and name, or nothing
first_failure() {
  local dir=$1 selector=$2 name result
  shift 2
  for name in "$@"; do
    # shellcheck disable=SC2086
    result=$(run_test "$dir" "$name" $selector)
    [ "$result" = pass ] || { echo "$result $name"; return; }
  done
}

# failing_tests <copy> <selector> <test>...: runs the tests JOBS at a time
# and prints the names of those that do not pass
failing_tests() {
  local dir=$1 selector=$2 name
  shift 2
  mkdir -p "$dir/run"
  rm -f "$dir"/run/*.failed
  for name in "$@"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    # shellcheck disable=SC2086
    { [ "$(run_test "$dir" "$name" $selector)" = pass ] || echo "$name" > "$dir/run/$name.failed"; } &
  done
  wait
  cat "$dir"/run/*.failed 2> /dev/null | tr '\n' ' '
}

# Hash of everything that goes into the simulations of a copy
build_stamp() {
  (cd "$1" && find rtl dv/tb dv/model dv/unit Makefile dv/*.mk syn/*.mk formal/*.mk -type f \
    ! -name '*.py' -print0 | sort -z | xargs -0 sha256sum && verilator --version) |
    sha256sum | cut -d' ' -f1
}

UNIT_BINARIES="build/unit/mb_d4/Vmel_match_buffer_tb build/unit/mb_d32/Vmel_match_buffer_tb
build/unit/mb_d64/Vmel_match_buffer_tb build/unit/hot/Vmel_dc_buffer_hot_tb
build/unit/fine/Vmel_dc_buffer_fine_tb"
BINARIES="build/tb/mutant/Vmel_tb_top $UNIT_BINARIES"

# copy <dir> [id]: a fresh copy of the tree with the row planted, or with
# every row behind the selector when id is "schemata". The simulations of the
# last run in <dir> are kept only when they were built from exactly the same
# files.
copy() {
  local dir=$1 id=${2:-} fresh=$1.new file line old new binary
  rm -rf "$fresh"
  mkdir -p "$fresh"
  # In the table run a row of its own starts from the table copy with the
  # selector at 0, so ccache serves every module that the row leaves alone
  if [ $schemata -eq 1 ] && [ -n "$id" ] && [ "$id" != schemata ]; then
    (cd "$table_copy" && git -C "$OLDPWD" ls-files | cat - <(echo rtl/mel_mutant_pkg.sv) |
      xargs cp --parents -t "$fresh")
    # A row that the copy could not guard takes its file from the tree,
    # because the guard of another row may have rewritten its line (M252
    # stands on the second line of the statement that M236 joins)
    if awk -F'\t' -v id="$id" '$1 == id && $2 != "guarded" && $2 != "separate" { found = 1 }
        END { exit !found }' "$table_copy/schemata.plan"; then
      file=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$table")
      cp "$file" "$fresh/$file"
    fi
  else
    git ls-files -z | xargs -0 cp --parents -t "$fresh"
  fi
  if [ "$id" = schemata ]; then
    python3 dv/mutants/schemata.py "$fresh" --table "$table" --plan "$fresh/schemata.plan" \
      > "$fresh/apply.out" 2> "$fresh/apply.log"
    echo $? > "$fresh/apply.status"
  elif [ -n "$id" ]; then
    IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
    python3 dv/mutants/apply.py "$fresh/$file" "$line" "$old" "$new" --row "$id" --file "$file" \
      > "$fresh/apply.out" 2> "$fresh/apply.log"
    echo $? > "$fresh/apply.status"
  fi
  build_stamp "$fresh" > "$fresh/stamp"
  if [ -f "$dir/stamp" ] && cmp -s "$dir/stamp" "$fresh/stamp"; then
    for binary in $BINARIES; do
      if [ -f "$dir/$binary" ]; then
        mkdir -p "$(dirname "$fresh/$binary")"
        mv "$dir/$binary" "$fresh/$binary"
        touch "$fresh/$binary"
      fi
    done
  fi
  rm -rf "$dir"
  mv "$fresh" "$dir"
}

# Keep the simulations of a copy, drop the objects
tidy() {
  local dir=$1 binary keep=$1/keep
  mkdir -p "$keep"
  for binary in $BINARIES; do
    [ -f "$dir/$binary" ] && mkdir -p "$(dirname "$keep/$binary")" && mv "$dir/$binary" "$keep/$binary"
  done
  rm -rf "$dir/build"
  [ -d "$keep/build" ] && mv "$keep/build" "$dir/build"
  rm -rf "$keep"
}

# build <copy> <target> <jobs> [make variable ...]: prints the seconds it
# took, fails on a build error. A simulation kept from an earlier run is not
# built again.
build() {
  local dir=$1 target=$2 jobs_here=${3:-1} start=$SECONDS config missing=0 attempt
  shift 3 2> /dev/null || shift $#
  case $target in
    tb-mutant) [ -f "$dir/build/tb/mutant/Vmel_tb_top" ] || missing=1 ;;
    *) for config in d4 d32 d64; do
         [ -f "$dir/build/unit/mb_$config/Vmel_match_buffer_tb" ] || missing=1
       done
       [ -f "$dir/build/unit/hot/Vmel_dc_buffer_hot_tb" ] || missing=1
       [ -f "$dir/build/unit/fine/Vmel_dc_buffer_fine_tb" ] || missing=1 ;;
  esac
  # A build stopped by a signal from outside is no build error, so it gets
  # one more try
  if [ $missing -eq 1 ]; then
    for attempt in 1 2; do
      make -C "$dir" --no-print-directory "$target" BUILD=build JOBS="$jobs_here" "$@" >> "$dir/build.log" 2>&1 && break
      grep -qE '\] (Terminated|Killed)$' "$dir/build.log" && [ $attempt -eq 1 ] && continue
      return 1
    done
  fi
  echo $((SECONDS - start))
}

run_one() {
  local id=$1 file line test dir where tests name result seconds
  local build_time=0 test_start
  IFS=$'\t' read -r _ file line _ _ _ test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$out/$id
  copy "$dir" "$id"
  case $(cat "$dir/apply.status") in
    0) ;;
    2) echo "$id AMBIGUOUS $file:$line $(cat "$dir/apply.log")"; return ;;
    *) echo "$id GONE $file:$line $(cat "$dir/apply.log")"; return ;;
  esac
  where=$(cat "$dir/apply.out")
  where=${where#"$dir.new/"}

  tests=$(echo $(row_tests "$test" "$file"))

  if [[ " $tests " == *" unit_match_buffer "* ]] ||
     { [ $build_only -eq 1 ] && [[ $file == rtl/mel_match_buffer.sv ]]; }; then
    seconds=$(build "$dir" unit-build) || { echo "$id NOBUILD $where unit-build"; return; }
    build_time=$((build_time + seconds))
  fi
  # A row of the table run in a copy of its own builds without the ccache
  # layout and optimisation, because nothing of the table copy can be
  # reused and a killed row stops at its first failure
  local flags=()
  [ $schemata -eq 1 ] && flags=("MUTANT_VFLAGS=-CFLAGS -O0")
  if [ $build_only -eq 1 ] || [ "$tests" != unit_match_buffer ]; then
    seconds=$(build "$dir" tb-mutant 1 "${flags[@]}") || { echo "$id NOBUILD $where tb-mutant"; return; }
    build_time=$((build_time + seconds))
  fi
  tidy "$dir"
  if [ $build_only -eq 1 ]; then
    echo "$id BUILT $where (build ${build_time} s)"
    return
  fi

  test_start=$SECONDS
  # shellcheck disable=SC2086
  read -r result name < <(first_failure "$dir" "" $tests)
  case ${result:-} in
    fail) echo "$id KILLED $where by $name (build ${build_time} s, test $((SECONDS - test_start)) s)" ;;
    '') echo "$id SURVIVED $where (build ${build_time} s, test $((SECONDS - test_start)) s)" ;;
    *) echo "$id ERROR $where $name ended by $result (build ${build_time} s)" ;;
  esac
}

# Status word of a listed survivor (proved or waived), empty when not listed
listed_status() {
  awk -v id="$1" '$1 == id { print $2; exit }' "$listed"
}

listed_reason() {
  awk -v id="$1" '$1 == id { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$listed"
}

# A proved row counts only when every one of its proof commands exits 0.
# The commands of one row run one after another, so that a row holds at
# most one proof's memory at a time.
run_proofs() {
  local id=$1 scope arguments count=0 outside=0 status command_start times=""
  while read -r _ scope arguments; do
    case $scope in
      ci) ;;
      outside)
        if [ $ci_scope -eq 1 ]; then
          outside=$((outside + 1))
          continue
        fi
        ;;
      *) echo "$id UNPROVED scope '$scope' in $proofs is neither ci nor outside"; return ;;
    esac
    count=$((count + 1))
    command_start=$SECONDS
    # shellcheck disable=SC2086
    dv/mutants/prove.sh "$id" $arguments > "$out/$id.proof$count.log" 2>&1
    status=$?
    if [ $status -ne 0 ]; then
      echo "$id UNPROVED prove.sh $id $arguments exited $status ($(tail -n 1 "$out/$id.proof$count.log"))"
      return
    fi
    times="$times $((SECONDS - command_start))"
  done < <(awk -v id="$id" '$1 == id' "$proofs")
  if [ $outside -gt 0 ] && [ $count -eq 0 ]; then
    echo "$id PROVED_OUTSIDE by $outside proof commands that run outside CI (make mutants-table)"
    return
  fi
  if [ $count -eq 0 ]; then
    echo "$id UNPROVED no proof command in $proofs"
    return
  fi
  if [ $outside -gt 0 ]; then
    echo "$id PROVED by $count proof commands (s each:$times), $outside more outside CI"
  else
    echo "$id PROVED by $count proof commands (s each:$times)"
  fi
}

# A row behind the selector, run on the table copy's own simulations
run_guarded() {
  local id=$1 test=$2 where=$3 file=$4 name result test_start=$SECONDS
  # shellcheck disable=SC2046
  read -r result name < <(first_failure "$table_copy" "${id#M}" $(row_tests "$test" "$file"))
  case ${result:-} in
    fail) echo "$id KILLED $where by $name (test $((SECONDS - test_start)) s)" ;;
    '') echo "$id SURVIVED $where (test $((SECONDS - test_start)) s)" ;;
    *) echo "$id ERROR $where $name ended by $result" ;;
  esac
}

# One row of the table run
run_table_row() {
  local id=$1 file test word where
  IFS=$'\t' read -r _ file _ _ _ _ test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  case $(listed_status "$id") in
    proved) run_proofs "$id"; return ;;
    waived) echo "$id WAIVED $(listed_reason "$id")"; return ;;
  esac
  IFS=$'\t' read -r _ word where _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table_copy/schemata.plan")
  if [ "${word:-}" = guarded ]; then
    run_guarded "$id" "$test" "$where" "$file"
  else
    run_one "$id"
  fi
}

# Rows of the table run by kind: proved rows run their proofs, rows that
# schemata.py left out get copies of their own, and the guarded rows split
# into those that run the unit tests and the rest
classify_rows() {
  local id file test
  proved_ids=() own_ids=() guarded_ids=() unit_ids=()
  for id in "${ids[@]}"; do
    IFS=$'\t' read -r _ file _ _ _ _ test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
    if [ "$(listed_status "$id")" = proved ]; then
      proved_ids+=("$id")
    elif [ -n "$(listed_status "$id")" ]; then
      guarded_ids+=("$id")
    elif ! awk -F'\t' -v id="$id" '$1 == id && $2 == "guarded" { found = 1 } END { exit !found }' \
         "$table_copy/schemata.plan"; then
      own_ids+=("$id")
    elif [[ " $(echo $(row_tests "$test" "$file")) " == *" unit_match_buffer "* ]]; then
      unit_ids+=("$id")
    else
      guarded_ids+=("$id")
    fi
  done
}

# Proofs need no simulation, so they start before the build and run beside
# everything else, at most PROOF_JOBS at a time, because each can take a few
# GB. Each chain takes the next row that no other chain has claimed, the
# rows with most proof commands first.
start_proofs() {
  local chain claims=$out/proof-claims id
  rm -rf "$claims"
  mkdir -p "$claims"
  mapfile -t proof_queue < <(for id in "${proved_ids[@]}"; do
    echo "$(awk -v id="$id" '$1 == id' "$proofs" | wc -l) $id"; done | sort -s -k1,1nr | cut -d' ' -f2)
  proof_pids=""
  for ((chain = 0; chain < proof_jobs; chain++)); do
    (
      for id in "${proof_queue[@]}"; do
        mkdir "$claims/$id" 2> /dev/null || continue
        run_table_row "$id" > "$out/$id.result"
      done
    ) &
    proof_pids="$proof_pids $!"
  done
}

# unit_binaries_ready: waits for every unit testbench of the table copy and
# fails when one did not build
unit_binaries_ready() {
  local binary marker
  for binary in $UNIT_BINARIES; do
    marker=$table_copy/$(dirname "$binary")/build.status
    while [ ! -f "$marker" ]; do sleep 2; done
    [ "$(cat "$marker")" = 0 ] || return 1
  done
}

# One unit testbench of the table copy, built on one core
build_unit_binary() {
  local binary=$1 status
  mkdir -p "$table_copy/$(dirname "$binary")"
  make -C "$table_copy" --no-print-directory "$binary" BUILD=build JOBS=1 \
    > "$table_copy/$(dirname "$binary")/make.log" 2>&1
  status=$?
  echo $status > "$table_copy/$(dirname "$binary")/build.status"
}

# A test at selector 0, whose result a row's kill needs
selector_zero() {
  local name=$1
  if [ "$name" = unit_match_buffer ] && ! unit_binaries_ready; then
    echo error > "$out/selector0/$name"
    return
  fi
  run_test "$table_copy" "$name" 0 > "$out/selector0/$name"
}

# A guarded row that runs the unit tests waits for their testbenches
unit_row() {
  local id=$1 where
  if ! unit_binaries_ready; then
    where=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table_copy/schemata.plan")
    echo "$id ERROR $where unit_match_buffer ended by a unit testbench that did not build"
    return
  fi
  run_table_row "$id"
}

# Unit testbenches, the rows in copies of their own, the selector 0 tests
# and the rows share one pool of JOBS slots, the longest kinds first. The
# unit tests come last, when their testbenches are most likely built.
run_table_pool() {
  local binary name id
  rm -rf "$out/selector0"
  mkdir -p "$out/selector0"
  # The proof chains run beside the pool and take none of its slots
  pool_wait() {
    local running
    while :; do
      running=$(jobs -rp | grep -vxF -f <(tr ' ' '\n' <<< "$proof_pids" | grep .) | wc -l)
      [ "$running" -ge "$jobs" ] || return 0
      wait -n
    done
  }
  if [ $unit_needed -eq 1 ]; then
    for binary in $UNIT_BINARIES; do
      rm -f "$table_copy/$(dirname "$binary")/build.status"
      pool_wait
      build_unit_binary "$binary" &
    done
  fi
  for id in "${own_ids[@]}"; do
    pool_wait
    run_table_row "$id" > "$out/$id.result" &
  done
  for name in $base_tests; do
    [ "$name" = unit_match_buffer ] && continue
    pool_wait
    selector_zero "$name" &
  done
  for id in "${guarded_ids[@]}"; do
    pool_wait
    run_table_row "$id" > "$out/$id.result" &
  done
  if [ $unit_needed -eq 1 ]; then
    pool_wait
    selector_zero unit_match_buffer &
  fi
  for id in "${unit_ids[@]}"; do
    pool_wait
    unit_row "$id" > "$out/$id.result" &
  done
  wait

  # A kill counts only where selector 0 passes the same test
  local failed="" result word killer
  for name in $base_tests; do
    result=$(cat "$out/selector0/$name" 2> /dev/null)
    [ "$result" = pass ] || failed="$failed $name (${result:-no result})"
  done
  for id in "${ids[@]}"; do
    read -r _ word _ < "$out/$id.result" 2> /dev/null || continue
    [ "$word" = KILLED ] || continue
    killer=$(awk '{ for (i = 1; i < NF; i++) if ($i == "by") { print $(i + 1); exit } }' "$out/$id.result")
    result=$(cat "$out/selector0/$killer" 2> /dev/null)
    if [ "$result" != pass ]; then
      echo "$id ERROR $(cut -d' ' -f3 "$out/$id.result") killed by $killer, which selector 0" \
        "ended by ${result:-no result}" > "$out/$id.result"
    fi
  done
  if [ -n "$failed" ]; then
    echo "mutants: selector 0 fails$failed"
    selector_failed=1
  else
    echo "selector 0 passes $(wc -w <<< "$base_tests") tests"
  fi
}

start=$SECONDS

# The generator, model and stimulus come from the unmutated tree
if ! make --no-print-directory tb-gen > "$out/gen.log" 2>&1 || ! make_stimulus; then
  echo "mutants: generator or stimulus failed"
  exit 1
fi

if [ $schemata -eq 1 ]; then
  # Every row goes into one copy behind mel_mutant_pkg::active. Rows that
  # schemata.py leaves out are run in their own copies below.
  table_copy=$out/table
  copy "$table_copy" schemata
  case $(cat "$table_copy/apply.status") in
    0|2) ;;
    *) echo "mutants: schemata.py failed: $(tail -n 3 "$table_copy/apply.log")"; exit 1 ;;
  esac
  separate=$(awk -F'\t' '$2 != "guarded" { printf " %s (%s)", $1, $2 }' "$table_copy/schemata.plan")
  echo "table copy planted, rows in copies of their own:${separate:- none}"

  # Selector 0 is the unmutated design and must pass every test that a row
  # will run. The match-core unit testbenches are built only when one of
  # those is the unit test.
  base_tests=""
  for id in "${ids[@]}"; do
    [ -n "$(listed_status "$id")" ] && continue
    IFS=$'\t' read -r _ file _ _ _ _ test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
    base_tests="$base_tests $(row_tests "$test" "$file")"
  done
  base_tests=$(tr ' ' '\n' <<< "$base_tests" | awk 'NF && !seen[$1]++')
  unit_needed=0
  grep -qx unit_match_buffer <<< "$base_tests" && unit_needed=1
  build_start=$SECONDS
  if [ $build_only -eq 1 ]; then
    if ! build "$table_copy" tb-mutant "$jobs" > /dev/null ||
       { [ $unit_needed -eq 1 ] && ! build "$table_copy" unit-build "$jobs" > /dev/null; }; then
      echo "mutants: the table copy does not build, see $table_copy/build.log"
      exit 1
    fi
    tidy "$table_copy"
    echo "table copy built in $((SECONDS - build_start)) s"
  else
    classify_rows
    start_proofs
    if ! build "$table_copy" tb-mutant "$jobs" > /dev/null; then
      echo "mutants: the table copy does not build, see $table_copy/build.log"
      kill $proof_pids 2> /dev/null
      exit 1
    fi
    echo "table copy testbench built in $((SECONDS - build_start)) s"
  fi
else
  # The unmutated tree must pass every test, or no kill means anything
  base=$out/base
  copy "$base"
  if ! build "$base" tb-mutant "$jobs" > /dev/null || ! build "$base" unit-build "$jobs" > /dev/null; then
    echo "mutants: the unmutated tree does not build"
    exit 1
  fi
  tidy "$base"
  echo "unmutated tree built in $((SECONDS - start)) s"

  # Only the tests that the chosen rows run need to pass here
  base_tests="unit_match_buffer $SUITE"
  named=$(for id in "${ids[@]}"; do awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$table"; done | sort -u)
  if [ -n "$named" ] && ! grep -qE '^(-|survived)' <<< "$named"; then
    base_tests=$(echo $named)
  fi

  if [ $build_only -eq 0 ]; then
    # shellcheck disable=SC2086
    failed=$(failing_tests "$base" "" $base_tests)
    if [ -n "$failed" ]; then
      echo "mutants: the unmutated tree fails $failed"
      exit 1
    fi
    echo "unmutated tree passes, $((SECONDS - start)) s"
  fi
fi

if [ $schemata -eq 1 ] && [ $build_only -eq 0 ]; then
  run_table_pool
elif [ $schemata -eq 0 ]; then
  for id in "${ids[@]}"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_one "$id" > "$out/$id.result" &
  done
  wait
fi
if [ $schemata -eq 1 ] && [ $build_only -eq 1 ]; then
  echo "mutants: table copy built, $((SECONDS - start)) s"
  exit 0
fi

results=()
for id in "${ids[@]}"; do
  results+=("$out/$id.result")
done
cat "${results[@]}" 2> /dev/null
command -v ccache > /dev/null && ccache --show-stats | grep -E '^ *(Hits|Misses):' | head -2 | sed 's/^ */ccache /'

# Outcome of every row. A result that is missing, holds more than one line
# or names no known outcome counts as an error, never as a kill.
declare -A outcome
for id in "${ids[@]}"; do
  word=$(awk -v id="$id" 'NR == 1 && $1 == id { print $2 } NR > 1 { print "UNPARSED" }' \
    "$out/$id.result" 2> /dev/null | tail -1)
  case $word in
    KILLED|SURVIVED|ERROR|NOBUILD|GONE|AMBIGUOUS|PROVED|PROVED_OUTSIDE|UNPROVED|WAIVED) ;;
    BUILT) [ $build_only -eq 1 ] || word=UNPARSED ;;
    *) word=UNPARSED ;;
  esac
  outcome[$id]=$word
done

rows_with() {
  local id
  for id in "${ids[@]}"; do
    [[ " $* " == *" ${outcome[$id]} "* ]] && echo "$id"
  done | tr '\n' ' '
}

status=0
[ "${selector_failed:-0}" -eq 1 ] && status=1
unfinished=$(rows_with ERROR AMBIGUOUS UNPARSED UNPROVED)
[ -n "$unfinished" ] && echo "mutants: rows that ended in error: $unfinished"
[ -n "$(rows_with UNPROVED)" ] && echo "mutants: rows whose proof failed: $(rows_with UNPROVED)"
[ -n "$(rows_with NOBUILD)" ] && echo "mutants: rows that do not build: $(rows_with NOBUILD)"
[ -n "$(rows_with GONE)" ] && echo "mutants: rows whose line is gone: $(rows_with GONE)"
errors=$(wc -w <<< "$unfinished")
no_build=$(rows_with NOBUILD | wc -w)
gone=$(rows_with GONE | wc -w)
[ $((errors + no_build + gone)) -eq 0 ] || status=1

if [ $build_only -eq 1 ]; then
  echo "mutants: ${#ids[@]} rows, $(rows_with BUILT | wc -w) built, $errors error," \
    "$no_build no-build, $gone gone, $((SECONDS - start)) s"
  exit $status
fi

# A survivor passes only when survivors.txt lists it as proved or waived.
# The table run proves a proved row and does not run a waived one. The other
# runs take both listings as they stand, after the whole suite.
killed=$(rows_with KILLED | wc -w)
proved=$(rows_with PROVED | wc -w)
proved_outside=$(rows_with PROVED_OUTSIDE | wc -w)
[ "$proved_outside" -gt 0 ] && echo "mutants: rows whose proofs run outside CI, not run here: $(rows_with PROVED_OUTSIDE)"
waived=$(rows_with WAIVED | wc -w)
unlisted=0
for id in $(rows_with WAIVED); do
  echo "$id waived: $(listed_reason "$id")"
done
for id in $(rows_with SURVIVED); do
  case $(listed_status "$id") in
    proved)
      echo "$id survived, listed as proved: $(listed_reason "$id")"
      proved=$((proved + 1))
      ;;
    waived)
      echo "$id survived, waived: $(listed_reason "$id")"
      waived=$((waived + 1))
      ;;
    *)
      echo "$id survived and is not listed as proved or waived in $listed"
      unlisted=$((unlisted + 1))
      status=1
      ;;
  esac
done
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows waived, where at most two may be"
  status=1
fi

if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no rows to run"
  status=1
fi
proved_text="$proved proved"
[ "$proved_outside" -gt 0 ] && proved_text="$((proved + proved_outside)) proved ($proved_outside by proofs not run here)"
echo "mutants: ${#ids[@]} rows, $killed killed, $proved_text, $waived waived," \
  "$unlisted survived and not listed, $errors error, $no_build no-build, $gone gone," \
  "$((SECONDS - start)) s"
exit $status
