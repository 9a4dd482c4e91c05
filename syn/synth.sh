#!/usr/bin/env bash
# Synthesis of the 8 + 2 build and of the full-size units (synth.sh OUT_DIR RTL_FILES...)
set -euo pipefail

out=$1
shift
files="$*"
here=$(cd "$(dirname "$0")" && pwd)
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp

run_yosys() {
  local name=$1
  local top=$2
  local params=$3
  local dir=$out/$name
  mkdir -p "$dir"
  rm -f "$dir/netlist.v" "$dir/stat.json"
  if ! SYNTH_TOP=$top SYNTH_OUT=$dir SYNTH_PARAMS=$params SYNTH_FILES=$files \
    yosys -q -l "$dir/yosys.log" -c "$here/synth.tcl" >/dev/null; then
    echo "synth $name: yosys failed, see $dir/yosys.log" >&2
    return 1
  fi
  if grep -q "Warning" "$dir/check.txt"; then
    grep "Warning" "$dir/check.txt" | head -n 20 >&2
    echo "synth $name: check found problems in the mapped netlist" >&2
    return 1
  fi
  echo "synth $name: done"
}

# Full-size units that grow with the source count
# The other units are the same at both sizes, and the DC buffer and strip
# group are taken per instance from the 8 + 2 run. We avoid a whole full-size
# top because 72 sources in one Yosys process take far too long.
full_units() {
  run_yosys full_mel_validation_table mel_validation_table "NUM_SRC 72 NUM_SG 8" &&
    run_yosys full_mel_event_builder mel_event_builder "NUM_SRC 72 NUM_DC 64" &&
    run_yosys full_mel_monitor mel_monitor "NUM_SRC 72 NUM_DC 64" &&
    run_yosys full_mel_config mel_config "NUM_SRC 72"
}

mkdir -p "$out"
run_yosys small mel_top "NUM_DC 8 NUM_SG 2" &
small_job=$!
full_units &
full_job=$!

status=0
wait $small_job || status=1
wait $full_job || status=1
if ((status)); then
  echo "synth: FAIL" >&2
  exit 1
fi

# Per-unit table and TMR check
python3 "$here/synth_report.py" \
  --small "$out/small/stat.json" \
  --small-netlist "$out/small/netlist.v" \
  --full-units mel_validation_table:"$out/full_mel_validation_table/stat.json" \
  mel_event_builder:"$out/full_mel_event_builder/stat.json" \
  mel_monitor:"$out/full_mel_monitor/stat.json" \
  mel_config:"$out/full_mel_config/stat.json" \
  --full-dc 64 --full-sg 8 | tee "$out/report.txt"
