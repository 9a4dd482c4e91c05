#!/usr/bin/env bash
# Layout summary per unit (pnr_report.sh WORK_DIR UNIT, or pnr_report.sh ROOT for all)
set -uo pipefail

fail=0

problem() {
  echo "  $1: $2"
  fail=1
}

# Worst path of one kind (max or min) in a report: start, end, cells between
# launch and capture (the launching flop excluded) and slack
path_line() {
  awk -v kind="$2" '
    /^Startpoint:/ { start = $2; reading = 1; depth = 0; launch = 0; arrived = 0; counting = 0; next }
    reading && /^Endpoint:/ { end = $2 }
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
    END { if (found) print line; else print "no " kind " path in the report" }
  ' "$1"
}

report_unit() {
  local dir=$1
  local unit=$2
  local base="$dir/reports/asap7/$unit/base"
  local logs="$dir/logs/asap7/$unit/base"
  local checks="$base/6_checks.rpt"
  local route_log="$logs/5_2_route.log"

  echo "$unit"
  if [[ ! -f $dir/results/asap7/$unit/base/6_final.odb ]]; then
    problem "flow" "no 6_final.odb, the flow did not finish"
  fi
  if [[ ! -f $checks ]]; then
    problem "checks" "missing $checks"
    return
  fi

  # Summary lines, exactly in this order
  local cells area nets routed
  local line
  mapfile -t lines < <(head -n 4 "$checks")
  line=${lines[0]:-}
  if [[ $line =~ ^cells\ ([0-9]+)\ area\ ([0-9.]+)$ ]]; then
    cells=${BASH_REMATCH[1]}
    area=${BASH_REMATCH[2]}
    printf "  %-22s %s\n" "cells" "$cells"
    printf "  %-22s %s um^2\n" "area" "$area"
  else
    problem "cells" "cannot read '$line'"
  fi

  line=${lines[1]:-}
  if [[ $line =~ ^nets\ ([0-9]+)\ routed\ ([0-9]+)$ ]]; then
    nets=${BASH_REMATCH[1]}
    routed=${BASH_REMATCH[2]}
    printf "  %-22s %s of %s\n" "routed nets" "$routed" "$nets"
    if ((routed != nets || nets == 0)); then
      problem "routing" "$((nets - routed)) nets without a wire"
    fi
  else
    problem "routing" "cannot read '$line'"
  fi

  local number='-?[0-9]+\.[0-9]+'
  line=${lines[2]:-}
  if [[ $line =~ ^corner\ WC\ max\ worst\ ($number)\ total\ ($number)\ failing\ ([0-9]+)\ endpoints\ ([0-9]+)$ ]]; then
    printf "  %-22s %s ps (TNS %s ps, %s of %s endpoints failing)\n" "setup WNS at WC" \
      "${BASH_REMATCH[1]}" "${BASH_REMATCH[2]}" "${BASH_REMATCH[3]}" "${BASH_REMATCH[4]}"
    if [[ ${BASH_REMATCH[1]} == -* ]]; then
      problem "setup" "$(path_line "$checks" max)"
    fi
  else
    problem "setup" "cannot read '$line'"
  fi

  line=${lines[3]:-}
  if [[ $line =~ ^corner\ BC\ min\ worst\ ($number)\ total\ ($number)\ failing\ ([0-9]+)\ endpoints\ ([0-9]+)$ ]]; then
    printf "  %-22s %s ps (%s of %s endpoints failing)\n" "worst hold at BC" \
      "${BASH_REMATCH[1]}" "${BASH_REMATCH[3]}" "${BASH_REMATCH[4]}"
    if [[ ${BASH_REMATCH[1]} == -* ]]; then
      problem "hold" "$(path_line "$checks" min)"
    fi
  else
    problem "hold" "cannot read '$line'"
  fi

  # Router result
  if [[ ! -f $route_log ]]; then
    problem "DRC" "missing $route_log"
  elif ! grep -q "Complete detail routing" "$route_log"; then
    problem "DRC" "detailed routing did not complete"
  else
    local drc
    drc=$(grep -E "Number of violations = [0-9]+" "$route_log" | tail -n 1 |
      sed -E 's/.*Number of violations = ([0-9]+).*/\1/')
    if [[ -z $drc ]]; then
      problem "DRC" "no violation count in $route_log"
    else
      printf "  %-22s %s\n" "router DRC" "$drc"
      if ((drc != 0)); then
        problem "DRC" "$drc violations after detailed routing"
      fi
    fi
  fi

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
      printf "  %-22s %s for %s voted bits\n" "TMR copy flops" "$copies" "$width"
      if ((copies != 3 * width)); then
        problem "TMR" "expected $((3 * width)) copy flops"
      fi
    fi
  fi
}

if (($# == 2)); then
  report_unit "$1" "$2"
elif (($# == 1)); then
  found=0
  for dir in "$1"/*/; do
    unit=$(basename "$dir")
    [[ -d $dir/reports/asap7/$unit ]] || continue
    found=1
    report_unit "${dir%/}" "$unit"
  done
  if ((found == 0)); then
    problem "units" "no unit reports under $1"
  fi
else
  echo "usage: $0 WORK_DIR UNIT | $0 ROOT" >&2
  exit 2
fi

if ((fail)); then
  echo "pnr report: FAIL"
  exit 1
fi
echo "pnr report: PASS"
