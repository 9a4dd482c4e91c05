#!/usr/bin/env bash
# Synthesis and slow-corner timing (synth.sh all|gls OUT_DIR RTL_FILES...),
# or one unit alone (synth.sh unit OUT_DIR TOP PARAMS RTL_FILES...)
set -euo pipefail

what=$1
out=$2
shift 2
if [[ $what == unit ]]; then
  unit_top=$1
  unit_params=$2
  shift 2
fi
files="$*"
here=$(cd "$(dirname "$0")" && pwd)
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp

# Fail with the first matching lines of a tool's output
# A report that was never written fails too, because grep alone would pass it.
fail_on_match() {
  local pattern=$1
  local file=$2
  local message=$3
  if [[ ! -f $file ]]; then
    echo "$file was not written" >&2
    return 1
  fi
  if grep -q "$pattern" "$file"; then
    grep "$pattern" "$file" | head -n 20 >&2
    echo "$message" >&2
    return 1
  fi
}

run_yosys() {
  local name=$1
  local top=$2
  local params=$3
  local dir=$out/$name
  mkdir -p "$dir"
  rm -f "$dir/netlist.v" "$dir/stat.json" "$dir/check.txt"
  if ! SYNTH_TOP=$top SYNTH_OUT=$dir SYNTH_PARAMS=$params SYNTH_FILES=$files \
    yosys -q -l "$dir/yosys.log" -c "$here/synth.tcl" >/dev/null; then
    echo "synth $name: yosys failed, see $dir/yosys.log" >&2
    return 1
  fi
  fail_on_match "Warning" "$dir/check.txt" "synth $name: check found problems in the mapped netlist" ||
    return 1
  echo "synth $name: done"
}

# Setup timing of every unit listed in the build's units.txt
run_sta() {
  local dir=$out/$1
  rm -f "$dir/timing.txt"
  if ! STA_NETLIST=$dir/netlist.v STA_REPORT=$dir/timing.txt STA_SDC=$here/pnr/constraint.sdc \
    STA_UNITS="$(cat "$dir/units.txt")" \
    sta -no_init -no_splash -exit "$here/sta.tcl" >"$dir/sta.log" 2>&1; then
    echo "sta $1: failed, see $dir/sta.log" >&2
    return 1
  fi
  fail_on_match "^Error" "$dir/sta.log" "sta $1: errors, see $dir/sta.log" || return 1
  echo "sta $1: done"
}

mkdir -p "$out"

# One unit at the parameters given, for syn/synth_unit.py
if [[ $what == unit ]]; then
  run_yosys "$unit_top" "$unit_top" "$unit_params"
  exit
fi

# Netlist test build at 2 double columns and 1 strip group
if [[ $what == gls ]]; then
  run_yosys gls mel_top "NUM_DC 2 NUM_SG 1"
  python3 "$here/synth_report.py" --small "$out/gls/stat.json" --small-netlist "$out/gls/netlist.v" \
    --title "Netlist test build (mel_top, NUM_DC 2, NUM_SG 1)" | tee "$out/gls/report.txt"
  exit "${PIPESTATUS[0]}"
fi

# Full-size units that grow with the source count
# The other units are the same at both sizes, and the DC buffer and strip
# group are taken per instance from the 8 + 2 run. We avoid a whole full-size
# top because 72 sources in one Yosys process take far too long.
full_units="mel_validation_table mel_event_builder mel_monitor mel_config"
full_params() {
  case $1 in
    mel_validation_table) echo "NUM_SRC 72 NUM_SG 8" ;;
    mel_event_builder | mel_monitor) echo "NUM_SRC 72 NUM_DC 64" ;;
    mel_config) echo "NUM_SRC 72" ;;
  esac
}

run_full() {
  for unit in $full_units; do
    run_yosys "full_$unit" "$unit" "$(full_params "$unit")" || return 1
  done
}

run_yosys small mel_top "NUM_DC 8 NUM_SG 2" &
small_job=$!
run_full &
full_job=$!

status=0
wait $small_job || status=1
wait $full_job || status=1
if ((status)); then
  echo "synth: FAIL" >&2
  exit 1
fi

# Per-unit cells and TMR check
full_stats=()
for unit in $full_units; do
  full_stats+=("$unit:$out/full_$unit/stat.json")
done
python3 "$here/synth_report.py" --small "$out/small/stat.json" --small-netlist "$out/small/netlist.v" \
  --full-units "${full_stats[@]}" --full-dc 64 --full-sg 8 --budget >"$out/report.txt" || status=1

# Timing of the 8 + 2 top and its units, and of the full-size units
python3 "$here/timing_report.py" units "$out/small/stat.json" mel_top >"$out/small/units.txt"
run_sta small &
small_job=$!
(
  for unit in $full_units; do
    echo "$unit $unit" >"$out/full_$unit/units.txt"
    run_sta "full_$unit" || exit 1
  done
) &
full_job=$!
wait $small_job || status=1
wait $full_job || status=1

reports=("8+2:$out/small/timing.txt")
expects=("8+2:$out/small/units.txt")
for unit in $full_units; do
  reports+=("full:$out/full_$unit/timing.txt")
  expects+=("full:$out/full_$unit/units.txt")
done
echo >>"$out/report.txt"
python3 "$here/timing_report.py" check --report "${reports[@]}" --expect "${expects[@]}" \
  >>"$out/report.txt" || status=1

cat "$out/report.txt"
if ((status)); then
  echo "synth: FAIL" >&2
  exit 1
fi
