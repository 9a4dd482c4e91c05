#!/usr/bin/env bash
# Gate-level reset check of the synthesized 8 + 2 netlist in Icarus (gls.sh SYNTH_DIR)
set -euo pipefail

dir=$1
netlist=$dir/netlist.v
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
here=$(cd "$(dirname "$0")" && pwd)

if [[ ! -f $netlist ]]; then
  echo "gls: no netlist at $netlist, run make synth first" >&2
  exit 1
fi

# Port widths of the netlist top
port_width() {
  awk -v port="$1" '
    /^module mel_top\(/ { inside = 1 }
    inside && /^endmodule/ { exit }
    inside && ($1 == "input" || $1 == "output") && $NF == port ";" {
      if ($2 ~ /^\[/) { split($2, range, /[\[:\]]/); print range[2] - range[3] + 1 }
      else print 1
      found = 1
      exit
    }
    END { if (!found) exit 1 }
  ' "$netlist"
}

num_dc=$(port_width col_valid)
num_sg=$(port_width strip_valid)
num_lanes=$(port_width lane_strobe)
col_hit=$(($(port_width col_hit) / num_dc))
strip_hit=$(($(port_width strip_hit) / num_sg))
strips=$(($(port_width strip_prompt) / num_sg))
block=$(($(port_width lane_block) / num_lanes))
time_bus=$(port_width time_bus)

# Compile and run
sim=$dir/gls
# Specify blocks are skipped, because the check is zero-delay and Icarus cannot
# parse the edge-sensitive paths of the flop models.
iverilog -g2012 -gno-specify -o "$sim" -s mel_gls_tb \
  -DCOL_HIT_W="$col_hit" -DSTRIP_HIT_W="$strip_hit" -DNUM_DC="$num_dc" -DNUM_SG="$num_sg" \
  -DNUM_LANES="$num_lanes" -DBLOCK_W="$block" -DTIME_BUS_W="$time_bus" -DSTRIPS_PER_SG="$strips" \
  "$here/gls/mel_gls_tb.sv" "$netlist" "$cells"/*RVT*.v "$cells/empty.v"

vvp -n "$sim" | tee "$dir/gls.log"
grep -q "^PASS" "$dir/gls.log"
