#!/usr/bin/env bash
# Runs the top-level tests on the coverage build and reports RTL line and
# branch coverage from the merged data
set -u
out=$1
sim=$2
gen=$3
mkdir -p "$out/run"
rm -f "$out"/run/*.dat

small_stim() {
  awk '($1 == "P" && $3 >= 8) || ($1 == "S" && $3 >= 2) { next } { print }' "$1" > "$2"
}

status=0
for stim in dv/tests/cases/*.stim; do
  name=$(basename "$stim" .stim)
  small_stim "$stim" "$out/run/$name.stim"
done
while read -r name profile seed options; do
  [ -z "$name" ] || [[ $name == \#* ]] && continue
  # shellcheck disable=SC2086
  "$gen" --profile "$profile" --seed "$seed" $options > "$out/run/$name.full"
  small_stim "$out/run/$name.full" "$out/run/$name.stim"
done < dv/tests/cases/seeds.txt

for stim in "$out"/run/*.stim; do
  name=$(basename "$stim" .stim)
  if ! timeout 900 "$sim" +name="$name" +seed=1 +stim="$stim" +verilator+rand+reset+2 \
      +verilator+seed+1 +verilator+coverage+file+"$out/run/$name.dat" > "$out/run/$name.log" 2>&1 ||
     ! grep -q '^PASS ' "$out/run/$name.log"; then
    echo "coverage run $name did not pass: $(grep -m1 -E '^FAIL|%Error' "$out/run/$name.log")"
    status=1
  fi
done

verilator_coverage --write-info "$out/merged.info" "$out"/run/*.dat || exit 1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out"/run/*.dat > /dev/null || exit 1
python3 dv/coverage_report.py "$out/merged.info" || status=1
exit $status
