#!/usr/bin/env bash
# Top-level tests on the synthesized 2 + 1 netlist (gls_test.sh SYNTH_DIR TB_BUILD [test pattern])
set -uo pipefail

dir=$1
tb=$2
pattern=${3:-.}
jobs=${JOBS:-2}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
netlist=$dir/netlist.v
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
work=$dir/test
num_dc=2
num_sg=1
mkdir -p "$work/run"

for file in "$netlist" "$tb/model/libmel_model.a" "$tb/gen/mel_gen"; do
  if [[ ! -f $file ]]; then
    echo "gls-test: $file is missing" >&2
    exit 1
  fi
done

# Cell models
# Verilator cannot run the UDP tables of the PDK's flop models, so the cells
# are modelled from the functions in the same slow-corner liberty files that
# synthesis mapped to.
libs=("$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz)
if ! yosys -q -l "$work/cells.log" -p "read_liberty -ignore_miss_func ${libs[*]}; write_verilog -noattr $work/cells.v" \
  >/dev/null; then
  echo "gls-test: cell models failed, see $work/cells.log" >&2
  exit 1
fi

# Copy flops of the configuration register, by name
tmr_module=$(grep -o '^module \\mel_tmr_reg\S*u_config\.u_tmr' "$netlist")
flops=$(TMR_MODULE=$tmr_module awk '
  index($0, ENVIRON["TMR_MODULE"]) == 1 { inside = 1; next }
  inside && /^endmodule/ { exit }
  inside && match($0, /\\copy_q\[[0-9]+\]_reg/) { print substr($0, RSTART + 8, RLENGTH - 13) }
' "$netlist" | sort -n)
count=$(echo "$flops" | grep -c .)
if ((count == 0 || count % 3)); then
  echo "gls-test: found $count configuration copy flops, not three per bit" >&2
  exit 1
fi
{
  echo "localparam int NetlistCopyWidth = $((count / 3));"
  echo
  echo "function automatic logic flop_copy_value(int index);"
  echo "  case (index)"
  for flop in $flops; do
    echo "    $flop: return ~dut.u_config.u_tmr.\\copy_q[$flop]_reg .IQN;"
  done
  echo "    default: return 1'bx;"
  echo "  endcase"
  echo "endfunction"
  echo
  echo "function automatic bit flip_flop_state(int index);"
  echo "  case (index)"
  for flop in $flops; do
    name="dut.u_config.u_tmr.\\copy_q[$flop]_reg .IQN"
    echo "    $flop: $name = ~$name;"
  done
  echo "    default: return 0;"
  echo "  endcase"
  echo "  return 1;"
  echo "endfunction"
} >"$work/mel_netlist_flops.svh"

# Testbench on the netlist
# The C++ is compiled at -O0. At the default -Os gcc had not finished the
# netlist's evaluation code after 15 minutes, and -O0 builds it in about 7.
sim=$work/obj/Vmel_tb_top
start=$SECONDS
if ! verilator --binary --timing --assert -j "$jobs" --x-assign unique --x-initial unique \
  --top-module mel_tb_top -DMEL_NETLIST -GNUM_DC=$num_dc -GNUM_SG=$num_sg \
  -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -Wno-UNOPTFLAT \
  -I"$root/dv/tb" -I"$here/gls" -I"$work" -CFLAGS "-I$root/dv/model" -Mdir "$work/obj" \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  "$root/rtl/mel_pkg.sv" "$root/dv/tb/mel_tb_pkg.sv" "$root/dv/tb/mel_tb_top.sv" \
  "$netlist" "$work/cells.v" "$(cd "$tb" && pwd)/model/libmel_model.a" >"$work/build.log" 2>&1; then
  grep -m5 '%Error' "$work/build.log" >&2
  echo "gls-test: netlist testbench did not build, see $work/build.log" >&2
  exit 1
fi
echo "gls-test: testbench built in $((SECONDS - start)) s"

# Stimulus
# Random traffic of the sources that the 2 + 1 build lacks is dropped.
keep_sources() {
  awk -v dc=$num_dc -v sg=$num_sg '($1 == "P" && $3 >= dc) || ($1 == "S" && $3 >= sg) { next } { print }'
}
names=()
failed_setup=()
stimulus() {
  local name=$1
  shift
  [[ $name =~ $pattern ]] || return 0
  if "$@" >"$work/run/$name.stim"; then
    names+=("$name")
  else
    failed_setup+=("$name")
  fi
}
generated() {
  "$tb/gen/mel_gen" "$@" | keep_sources
}
# The lane and scrub scenarios draw their traffic for the 8 + 2 build, so the
# two double columns see the rate they see there.
scenario() {
  python3 "$root/dv/tb/mel_stim.py" "$1" 1 --dc 8 --sg 2 | keep_sources
}
stimulus lossfree_1 generated --profile lossfree --seed 1 --rate 20 --strip-khz 50 --validate-khz 100 \
  --ticks 60000
stimulus reconfig_switch_reset generated --profile reconfig --seed 1 --switches 21
stimulus lane_changes scenario lanes
stimulus tmr_flip python3 "$here/gls/flip_stim.py" 1 --dc $num_dc --sg $num_sg
stimulus tmr_scrub scenario tmr

# Runs
run() {
  local name=$1 log=$work/run/$1.log begin=$SECONDS result
  timeout 3600 "$sim" +name="$name" +seed=1 +stim="$work/run/$name.stim" \
    +verilator+rand+reset+2 +verilator+seed+1 >"$log" 2>&1
  result=$(grep -m1 -E '^(PASS|FAIL) ' "$log" ||
    grep -m1 -E '%Error|%Fatal' "$log" || echo "FAIL $name no result")
  echo "$result ($(awk '$1 == "END" { print $2 }' "$work/run/$name.stim") ticks, $((SECONDS - begin)) s)" |
    tee "$work/run/$name.result"
}
for name in "${names[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run "$name" &
done
wait

# Summary
passed=0
failures=("${failed_setup[@]}")
for name in "${names[@]}"; do
  if grep -q '^PASS ' "$work/run/$name.result" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failures+=("$name")
  fi
done
((${#failures[@]})) && echo "gls-test failed: ${failures[*]}"
echo "gls-test: $passed passed, ${#failures[@]} failed"
if ((passed + ${#failures[@]} == 0)); then
  echo "gls-test: no test matches '$pattern'" >&2
  exit 1
fi
((${#failures[@]} == 0))
