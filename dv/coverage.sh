#!/usr/bin/env bash
# Runs the top-level tests on the coverage build and reports RTL line and
# branch coverage and the testbench's cover points
set -u
out=$1
sim=$2
gen=$3
mkdir -p "$out/run"
rm -f "$out"/run/*.dat

small_stim() {
  awk '($1 == "P" && $3 >= 8) || ($1 == "S" && $3 >= 2) { next } { print }' "$1" > "$2"
}

# A directed case whose double columns and strip groups land on distinct
# sources of the small build is folded onto it rather than cut, so cases
# such as a full buffer on double column 9 still run.
folded_stim() {
  awk 'NR == FNR {
         if ($1 == "P") { if (!($3 in dc)) { dc[$3] = 1; if (++dc_used[$3 % 8] > 1) clash = 1 } }
         if ($1 == "S") { if (!($3 in sg)) { sg[$3] = 1; if (++sg_used[$3 % 2] > 1) clash = 1 } }
         next
       }
       clash && (($1 == "P" && $3 >= 8) || ($1 == "S" && $3 >= 2)) { next }
       !clash && $1 == "P" { $3 = $3 % 8 }
       !clash && $1 == "S" { $3 = $3 % 2 }
       { print }' "$1" "$1" > "$2"
}

status=0
for stim in dv/tests/cases/*.stim; do
  name=$(basename "$stim" .stim)
  folded_stim "$stim" "$out/run/$name.stim"
done

# Refused switches and register accesses
python3 dv/tb/mel_stim.py registers 1 --dc 8 --sg 2 > "$out/run/registers_map.stim" || status=1
while read -r name profile seed options; do
  [ -z "$name" ] || [[ $name == \#* ]] && continue
  # The measurement run is cut to a million cycles here, which reaches the
  # same code and keeps the coverage run short.
  if [[ $options == *--min-validations* ]]; then
    options="--ticks 1000000"
  fi
  # shellcheck disable=SC2086
  "$gen" --profile "$profile" --seed "$seed" $options > "$out/run/$name.full"
  small_stim "$out/run/$name.full" "$out/run/$name.stim"
done < dv/tests/cases/seeds.txt

for stim in "$out"/run/*.stim; do
  name=$(basename "$stim" .stim)
  if ! timeout 900 "$sim" +name="$name" +seed=1 +stim="$stim" +verilator+rand+reset+2 \
      +verilator+seed+1 +verilator+coverage+file+"$out/run/$name.dat" > "$out/run/$name.log" 2>&1 ||
     ! grep -q '^PASS ' "$out/run/$name.log"; then
    if grep -q '^FAIL ' "$out/run/$name.log" && grep -qE "^$name([[:space:]]|\$)" dv/tests/known_failures.txt; then
      echo "coverage run $name failed, listed as a known failure: $(grep -m1 '^FAIL' "$out/run/$name.log")"
    else
      echo "coverage run $name did not pass: $(grep -m1 -E '^FAIL|%Error' "$out/run/$name.log")"
      status=1
    fi
  fi
done

verilator_coverage --write-info "$out/merged.info" "$out"/run/*.dat || exit 1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out"/run/*.dat > /dev/null || exit 1
python3 dv/coverage_report.py "$out/merged.info" "$out"/run/*.dat || status=1
exit $status
