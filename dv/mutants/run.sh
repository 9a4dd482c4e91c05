#!/usr/bin/env bash
# Run mutants from mutants.tsv, each planted in its own copy of the tree.
# Usage: dv/mutants/run.sh [id ...]   (all rows when no id is given)
set -u

table=dv/mutants/mutants.tsv
out=${MUTANT_BUILD:-build/mutants}
jobs=${JOBS:-2}
mkdir -p "$out"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
fi

# Small tests at the 8 + 2 size. Directed cases have few hits, so their
# sources are folded onto the small build; random traffic of absent sources
# is dropped instead, to avoid two hits on one pixel at one tick. Cases whose
# folded traffic would overflow or collide (corner_hit_cap and the
# compensation order test) are left out.
TOP_TESTS="corner_edges corner_full_buffer corner_late corner_same_tick corner_strip_edge
corner_switch_open corner_loss_switch corner_table_full corner_wrap corner_reset
corner_release_race corner_strip_order"
TOP_SEEDED="cmderr_1 fullload_1 self_validation_3 slices_3"
TOP_SCRIPTED="monitor_service:monitor registers_map:registers cmd_errors_detail:cmd_errors
tmr_scrub:tmr lane_changes:lanes noepoch_runs:noepoch"

fold_stim() {
  awk '$1 == "P" { $3 = $3 % 8 } $1 == "S" { $3 = $3 % 2 } { print }' "$1" > "$2"
}

small_stim() {
  awk '($1 == "P" && $3 >= 8) || ($1 == "S" && $3 >= 2) { next } { print }' "$1" > "$2"
}

# Run the top-level tests on one copy; prints the first test that fails
run_top() {
  local dir=$1 name sim
  sim=$dir/build/tb/small/Vmel_tb_top
  mkdir -p "$dir/run"
  for name in $TOP_TESTS $TOP_SEEDED $TOP_SCRIPTED; do
    if [[ $name == *:* ]]; then
      python3 dv/tb/mel_stim.py "${name#*:}" 1 --dc 8 --sg 2 > "$dir/run/${name%%:*}.full"
      name=${name%%:*}
      fold_stim "$dir/run/$name.full" "$dir/run/$name.stim"
    elif [ -f "dv/tests/cases/$name.stim" ]; then
      fold_stim "dv/tests/cases/$name.stim" "$dir/run/$name.stim"
    else
      read -r _ profile seed options < <(awk -v n="$name" '$1 == n' dv/tests/cases/seeds.txt)
      # shellcheck disable=SC2086
      build/tb/gen/mel_gen --profile "$profile" --seed "$seed" $options > "$dir/run/$name.full"
      small_stim "$dir/run/$name.full" "$dir/run/$name.stim"
    fi
    if ! timeout 600 "$sim" +name="$name" +seed=1 +stim="$dir/run/$name.stim" \
        +verilator+rand+reset+2 +verilator+seed+1 > "$dir/run/$name.log" 2>&1 ||
       ! grep -q '^PASS ' "$dir/run/$name.log"; then
      echo "$name"
      return 0
    fi
  done
  return 1
}

run_one() {
  local id=$1 file line kind old new test dir caught
  IFS=$'\t' read -r _ file line kind old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  git ls-files -z | xargs -0 cp --parents -t "$dir"

  if ! python3 dv/mutants/apply.py "$dir/$file" "$line" "$old" "$new" > /dev/null; then
    echo "$id GONE $file:$line"
    return
  fi

  if [ "$test" = unit_match_buffer ]; then
    if ! make -C "$dir" --no-print-directory unit-build BUILD=build JOBS=1 > "$dir/build.log" 2>&1; then
      echo "$id NOBUILD $file:$line"
      return
    fi
    if make -C "$dir" --no-print-directory unit-test BUILD=build JOBS=1 > "$dir/test.log" 2>&1; then
      echo "$id SURVIVED $file:$line"
    else
      echo "$id KILLED $file:$line by unit_match_buffer"
    fi
    return
  fi

  if ! make -C "$dir" --no-print-directory tb-small BUILD=build JOBS=1 > "$dir/build.log" 2>&1; then
    echo "$id NOBUILD $file:$line"
    return
  fi
  if caught=$(run_top "$dir"); then
    echo "$id KILLED $file:$line by $caught"
  else
    echo "$id SURVIVED $file:$line"
  fi
}

# The generator and model come from the unmutated tree
make --no-print-directory tb-gen > /dev/null || { echo "generator build failed"; exit 1; }

# The unmutated tree must pass the same tests, or no kill means anything
base=$out/base
rm -rf "$base"
mkdir -p "$base"
git ls-files -z | xargs -0 cp --parents -t "$base"
if ! make -C "$base" --no-print-directory tb-small unit-build BUILD=build JOBS="$jobs" > "$base/build.log" 2>&1; then
  echo "mutants: the unmutated tree does not build"
  exit 1
fi
if caught=$(run_top "$base"); then
  echo "mutants: the unmutated tree fails $caught"
  exit 1
fi
if ! make -C "$base" --no-print-directory unit-test BUILD=build JOBS="$jobs" > "$base/test.log" 2>&1; then
  echo "mutants: the unmutated tree fails the unit tests"
  exit 1
fi

for id in "${ids[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$id" > "$out/$id.result" &
done
wait

results=()
for id in "${ids[@]}"; do
  results+=("$out/$id.result")
done
cat "${results[@]}"
killed=$(cat "${results[@]}" | grep -c ' KILLED ')
total=$(cat "${results[@]}" | grep -cvE ' (GONE|NOBUILD) ')
echo "mutants: $killed of $total killed"

# A survivor passes only when survivors.txt lists it with its reason
status=0
for id in $(cat "${results[@]}" | awk '$2 == "SURVIVED" { print $1 }'); do
  if reason=$(awk -v id="$id" '$1 == id { $1 = ""; print; found = 1 } END { exit !found }' dv/mutants/survivors.txt); then
    echo "$id survived, listed:$reason"
  else
    echo "$id survived and is not listed in dv/mutants/survivors.txt"
    status=1
  fi
done
exit $status
