#!/usr/bin/env bash
# Layout results (pnr_report.sh WORK_DIR UNIT for one unit, pnr_report.sh ROOT for every unit)
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
fail=0
problems=()

problem() {
  problems+=("$unit: $1: $2")
  fail=1
}

# Worst path of one kind (max or min) at one corner in the checks report:
# start, end, cells between launch and capture (the launching flop excluded)
# and slack
path_line() {
  awk -v kind="$2" -v corner="$3" '
    /^Startpoint:/ { start = $2; reading = 1; depth = 0; launch = 0; arrived = 0; counting = 0; next }
    reading && /^Endpoint:/ { end = $2 }
    reading && /^Corner:/ && $2 != corner { reading = 0; next }
    reading && /^Path Type:/ && $3 != kind { reading = 0; next }
    reading && !arrived && /clock network delay/ { counting = 1; next }
    reading && counting && /\(in\)$/ { launch = -1 }
    reading && counting && /_ASAP7_[0-9a-z]+_[A-Z]+\)$/ { depth++ }
    reading && counting && /data arrival time/ { counting = 0; arrived = 1 }
    reading && /slack \(/ {
      if (launch == 0) depth -= 2
      if (!found || $1 + 0 < worst + 0) {
        worst = $1
        line = sprintf("%s -> %s, depth %d, slack %s", start, end, depth, $1)
      }
      found = 1
      reading = 0
    }
    END { if (found) print line; else print "no " kind " path at " corner " in the report" }
  ' "$1"
}

# One corner line of the checks report: sets worst and failing, returns 1 if unreadable
number='-?[0-9]+\.[0-9]+'
corner_line() {
  local line=$1 corner=$2 kind=$3
  if [[ $line =~ ^corner\ $corner\ $kind\ worst\ ($number)\ total\ ($number)\ failing\ ([0-9]+)\ endpoints\ ([0-9]+)$ ]]; then
    worst=${BASH_REMATCH[1]}
    failing="${BASH_REMATCH[3]} of ${BASH_REMATCH[4]}"
    return 0
  fi
  return 1
}

# Reads one unit into the row fields and adds its problems
read_unit() {
  local dir=$1
  unit=$2
  local base="$dir/reports/asap7/$unit/base"
  local checks="$base/6_checks.rpt"
  local route_log="$dir/logs/asap7/$unit/base/5_2_route.log"
  local worst failing line
  cells=- area=- core=- routed=- setup_wc=- hold_bc=- hold_wc=- setup_bc=- drc=- tmr=""
  details=()

  if [[ ! -f $dir/results/asap7/$unit/base/6_final.odb ]]; then
    problem "flow" "no 6_final.odb, the flow did not finish"
  fi

  # Router result
  if [[ ! -f $route_log ]]; then
    problem "DRC" "missing $route_log"
  elif ! grep -q "Complete detail routing" "$route_log"; then
    problem "DRC" "detailed routing did not complete"
  else
    drc=$(grep -E "Number of violations = [0-9]+" "$route_log" | tail -n 1 |
      sed -E 's/.*Number of violations = ([0-9]+).*/\1/')
    if [[ -z $drc ]]; then
      drc=-
      problem "DRC" "no violation count in $route_log"
    elif ((drc != 0)); then
      problem "DRC" "$drc violations after detailed routing"
    fi
  fi

  if [[ ! -f $checks ]]; then
    problem "checks" "missing $checks"
    return
  fi

  # Summary lines, exactly in this order
  mapfile -t lines < <(head -n 8 "$checks")

  line=${lines[0]:-}
  if [[ $line =~ ^cells\ ([0-9]+)\ area\ ([0-9.]+)\ core\ ([0-9.]+)$ ]]; then
    cells=${BASH_REMATCH[1]}
    area=${BASH_REMATCH[2]}
    core=${BASH_REMATCH[3]}
  else
    problem "cells" "cannot read '$line'"
  fi

  line=${lines[1]:-}
  if [[ $line =~ ^nets\ ([0-9]+)\ routed\ ([0-9]+)$ ]]; then
    local nets=${BASH_REMATCH[1]}
    routed="${BASH_REMATCH[2]}/$nets"
    if ((BASH_REMATCH[2] != nets || nets == 0)); then
      problem "routing" "$((nets - BASH_REMATCH[2])) of $nets nets without a wire"
    fi
  else
    problem "routing" "cannot read '$line'"
  fi

  local index=2 name corner kind check
  for name in setup_wc hold_bc hold_wc setup_bc; do
    case $name in
      setup_wc) corner=WC kind=max check=setup ;;
      hold_bc) corner=BC kind=min check=hold ;;
      hold_wc) corner=WC kind=min check=hold ;;
      setup_bc) corner=BC kind=max check=setup ;;
    esac
    line=${lines[$index]:-}
    index=$((index + 1))
    if corner_line "$line" $corner $kind; then
      printf -v "$name" "%s" "$worst"
      details+=("$(printf "%-22s %s ps (%s endpoints failing)" "$check at $corner" "$worst" "$failing")")
      if [[ $worst == -* ]]; then
        problem "$check at $corner" "$(path_line "$checks" $kind $corner)"
      fi
    else
      problem "$check at $corner" "cannot read '$line'"
    fi
  done

  # Worst hold at the ports, BC
  local direction
  for direction in input output; do
    line=${lines[$index]:-}
    index=$((index + 1))
    if [[ $line =~ ^port\ BC\ min\ $direction\ worst\ ($number)\ from\ (.+)\ to\ (.+)$ ]]; then
      details+=("$(printf "%-22s %s ps (%s -> %s)" "hold at BC, $direction" "${BASH_REMATCH[1]}" \
        "${BASH_REMATCH[2]}" "${BASH_REMATCH[3]}")")
    elif [[ $line != "port BC min $direction none" ]]; then
      problem "$direction hold at BC" "cannot read '$line'"
    fi
  done

  # Voted register copies, three flops per bit of cfg_o
  if [[ $unit == mel_config ]]; then
    local final_v="$dir/results/asap7/$unit/base/6_final.v"
    if [[ ! -f $final_v ]]; then
      problem "TMR" "missing $final_v"
      return
    fi
    local copies width
    copies=$(grep -cE '^ *DFF[A-Za-z0-9_]+ +\\u_tmr\.copy_q\[' "$final_v")
    width=$(awk '$1 == "output" && $NF == "cfg_o;" { split($2, r, /[\[:\]]/); print r[2] - r[3] + 1 }' "$final_v")
    if [[ -z $width ]]; then
      problem "TMR" "no cfg_o port in $final_v"
    else
      tmr="$copies copy flops for $width voted bits"
      if ((copies != 3 * width)); then
        problem "TMR" "expected $((3 * width)) copy flops"
      fi
    fi
  fi
}

finish() {
  local item
  for item in "${problems[@]}"; do
    echo "  $item"
  done
  if ((fail)); then
    echo "pnr report: FAIL"
    exit 1
  fi
  echo "pnr report: PASS"
  exit 0
}

# One unit in full
if (($# == 2)); then
  read_unit "$1" "$2"
  echo "$unit"
  printf "  %-22s %s\n" "cells" "$cells" "cell area" "$area um^2" "core area" "$core um^2" \
    "routed nets" "$routed" "router DRC" "$drc"
  for item in "${details[@]}"; do
    echo "  $item"
  done
  if [[ -n $tmr ]]; then
    printf "  %-22s %s\n" "TMR" "$tmr"
  fi
  finish
fi

if (($# != 1)); then
  echo "usage: $0 WORK_DIR UNIT | $0 ROOT" >&2
  exit 2
fi

# Every unit of the Makefile's list, one row each
root=$1
units=$(env -u MAKEFLAGS -u MAKELEVEL make --no-print-directory -s -C "$here/.." pnr-units)
if [[ -z $units ]]; then
  unit=all
  problem "units" "no unit list from make pnr-units"
  finish
fi

echo "Layout per unit at the 8 + 2 size (ps, um^2)"
printf "%-22s %7s %9s %9s %9s %9s %9s %5s %13s\n" unit cells "core" "setup WC" "hold BC" \
  "hold WC" "setup BC" DRC routed
for name in $units; do
  read_unit "$root/$name" "$name"
  printf "%-22s %7s %9s %9s %9s %9s %9s %5s %13s\n" "$unit" "$cells" "$core" "$setup_wc" \
    "$hold_bc" "$hold_wc" "$setup_bc" "$drc" "$routed"
done
finish
