#!/usr/bin/env bash
# Sequential equivalence of one mutant with the unmutated design
# Usage: dv/mutants/prove.sh [--depth N] [--minutes M] [-G NAME=VALUE ...] [--invariant FILE] <id> [<user file>]
#        dv/mutants/prove.sh --selftest
set -u

root=$PWD
[ -f rtl/mel.f ] || { echo "prove: run from the top of the repository"; exit 3; }
table=$root/dv/mutants/mutants.tsv
depth=20
minutes=30
params=()
invariant=
selftest=0
args=()
while [ $# -gt 0 ]; do
  case $1 in
    --depth) depth=$2; shift 2 ;;
    --minutes) minutes=$2; shift 2 ;;
    -G) params+=("-G" "$2"); shift 2 ;;
    --invariant) invariant=$(realpath -e "$2") || { echo "prove: no invariant file $2"; exit 3; }
      shift 2 ;;
    --selftest) selftest=1; shift ;;
    -*) echo "prove: unknown option $1"; exit 3 ;;
    *) args+=("$1"); shift ;;
  esac
done

# Self-test
# Each case must end in a counterexample. M37 and M89 are killed by the
# suite, and M129 changes the builder's own sop output on the second run word
# of a slot, so a pass or an undecided run of any of them means the check is
# broken. M40 in the match core is run with every register compared and no
# guard, which must break the invariant, because stage B keeps a different
# index next to a marker.
if [ $selftest -eq 1 ]; then
  status=0
  for case in "M37 rtl/prim/mel_fifo.sv" "M89 rtl/mel_source_readout.sv" \
              "M129 rtl/mel_event_builder.sv" "M40 rtl/mel_match_buffer.sv /dev/null"; do
    read -r id user unguarded <<< "$case"
    if [ -z "$unguarded" ]; then
      "$0" --depth "$depth" --minutes "$minutes" "$id" "$user"
      rc=$?
      if [ $rc -eq 1 ]; then
        echo "prove selftest: $id disproved as expected"
      else
        echo "prove selftest: $id FAILED, exit status $rc where a counterexample was expected"
        status=1
      fi
    else
      mkdir -p "$root/build/prove"
      "$0" --depth "$depth" --minutes "$minutes" --invariant "$unguarded" "$id" "$user" |
        tee "$root/build/prove/selftest-$id.out"
      rc=${PIPESTATUS[0]}
      if [ $rc -eq 2 ] && grep -q "the invariant fails" "$root/build/prove/selftest-$id.out"; then
        echo "prove selftest: $id breaks the unguarded invariant as expected"
      else
        echo "prove selftest: $id FAILED, exit status $rc where a broken invariant was expected"
        status=1
      fi
    fi
  done
  [ $status -eq 0 ] && echo "prove selftest: PASS" || echo "prove selftest: FAIL"
  exit $status
fi

[ ${#args[@]} -ge 1 ] && [ ${#args[@]} -le 2 ] || { sed -n '3,4p' "$0"; exit 3; }
id=${args[0]}
for tool in yosys sby yosys-abc python3; do
  command -v $tool > /dev/null || { echo "prove: $tool not found"; exit 3; }
done
source "$root/syn/equiv/miter.sh" || { echo "prove: no syn/equiv/miter.sh"; exit 3; }

IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${file:-}" ] || { echo "prove: no row $id"; exit 3; }

# A fault in a primitive is proved inside one of its users, which is then the
# top of both sides. Only the user's ports are compared.
user=${args[1]:-$file}
top=$(basename "$user" .sv)
# A harness of several units is read after rtl/mel.f
harness=
case $user in
  dv/mutants/harness/*.sv)
    [ -f "$user" ] || { echo "prove: no harness $user"; exit 3; }
    harness=$root/$user ;;
  *) grep -qx "$user" rtl/mel.f || { echo "prove: $user is not in rtl/mel.f"; exit 3; } ;;
esac

work=$root/build/prove/$id
[ "$user" != "$file" ] && work=$work-$top
for ((i = 1; i < ${#params[@]}; i += 2)); do work=$work-${params[i]}; done
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gate.sv"
python3 dv/mutants/apply.py "$work/gate.sv" "$line" "$old" "$new" --row "$id" --file "$file" \
  > /dev/null || { echo "prove: $id cannot be planted"; exit 3; }
cd "$work" || exit 3
cmp -s gate.sv "$root/$file" && { echo "prove: $id leaves $file unchanged"; exit 3; }

deadline=$(( $(date +%s) + minutes * 60 ))
# timeout takes 0 as no limit, so the last second stays 1
left() {
  local seconds=$(( deadline - $(date +%s) ))
  echo $(( seconds > 0 ? seconds : 1 ))
}

# Both sides
# Every flip-flop starts at zero on both sides, which gives both the same
# power-up state, and the wrapper below holds reset in the first cycle, so the
# registers with a reset start from their reset values. A register without
# reset starts from zero on both sides. That is one power-up state of many,
# so a difference that only a nonzero power-up value could expose is outside
# the proof.
for side in gold gate; do
  sources=$(sed "s|^|$root/|" "$root/rtl/mel.f"; echo $harness)
  if [ $side = gate ]; then
    sources=$(echo "$sources" | sed "s|^$root/$file\$|$work/gate.sv|")
    echo "$sources" | grep -qx "$work/gate.sv" || { echo "prove: $file is not in rtl/mel.f"; exit 3; }
  fi
  cat > $side.ys << EOF
read_slang -D SYNTHESIS --ignore-assertions ${params[*]} --top $top $(echo $sources)
$(miter_side_script $top $side $side.ports)
$([ -n "$invariant" ] && printf 'expose -dff\ntee -q -o %s.state portlist %s' $side $side)
write_rtlil $side.il
EOF
  timeout -k 10 "$(left)" yosys -q -l $side.log $side.ys > /dev/null 2>&1 ||
    { echo "prove: $id yosys failed on the $side side, see $work/$side.log"; exit 3; }
done
sed -i 's/^module .*//' gold.ports gate.ports
cmp -s gold.ports gate.ports || { echo "prove: $id changes the ports of $top"; exit 3; }
if [ -n "$invariant" ]; then
  sed -i "/^module /d" gold.state gate.state
  sort -o gold.state gold.state
  sort -o gate.state gate.state
  cmp -s gold.state gate.state || { echo "prove: $id changes the registers of $top"; exit 3; }
fi

# Miter
# Both sides share every input, and reset is forced low in the first cycle
# and free afterwards. Every output of the top gets its own assertion.
# With an invariant, every register of the top is compared as well, and a
# register named in the file only while its guard register is low.
state=()
[ -n "$invariant" ] && state=(gold.state "$invariant")
python3 - gold.ports "${state[@]}" > miter.sv << 'EOF' || { echo "prove: $id miter not written"; exit 3; }
import re, sys
ports = []
for text in open(sys.argv[1]).read().split("\n"):
    if not text.strip():
        continue
    found = re.fullmatch(r"(input|output) \[(\d+):0\] ([A-Za-z_][A-Za-z0-9_]*)", text.strip())
    if not found:
        sys.exit(f"unparsed port line: {text}")
    ports.append((found[1], int(found[2]) + 1, found[3]))
names = [name for _, _, name in ports]
inputs = [(width, name) for kind, width, name in ports if kind == "input"]
outputs = [(width, name) for kind, width, name in ports if kind == "output"]
if not outputs:
    sys.exit("top has no outputs")
if "clk" not in names or "rst_n" not in names:
    sys.exit("top has no clk or rst_n, a fault in a combinational module is proved inside a user")

# Registers and their guards
registers = {}
guards = {}
if len(sys.argv) > 2:
    for text in open(sys.argv[2]).read().split("\n"):
        if not text.strip():
            continue
        found = re.fullmatch(r"(input|output) \[(\d+):0\] (\S+)", text.strip())
        if not found or (found[1] == "input" and found[3] not in names):
            sys.exit(f"unparsed register line: {text}")
        if found[3] not in names:
            registers[found[3]] = int(found[2]) + 1
    for text in open(sys.argv[3]).read().split("\n"):
        fields = text.split("#")[0].split()
        if not fields:
            continue
        if len(fields) != 2 or fields[0] not in registers or registers.get(fields[1]) != 1:
            sys.exit(f"invariant line names no register and one-bit guard register: {text}")
        guards[fields[0]] = fields[1]
labels = {name: "kept_" + re.sub(r"[^A-Za-z0-9_]", "_", name) for name in registers}
if len(set(labels.values())) != len(labels):
    sys.exit("two registers give the same assertion label")
print("module prove_miter (")
print(",\n".join(f"  input [{width - 1}:0] {name}" for width, name in inputs))
print(");")
print("  reg started_q = 1'b0;")
print("  reg [1:0] running_q = 2'b00;")
print("  wire side_rst_n = rst_n && started_q;")
print("  always @(posedge clk) begin")
print("    started_q <= 1'b1;")
print("    running_q <= {running_q[0], side_rst_n};")
print("  end")
for width, name in outputs:
    print(f"  wire [{width - 1}:0] gold_{name}, gate_{name};")
for name, width in registers.items():
    print(f"  wire [{width - 1}:0] gold_{labels[name]}, gate_{labels[name]};")
for side in ("gold", "gate"):
    connections = [f".{name}({'side_rst_n' if name == 'rst_n' else name})" for _, name in inputs]
    connections += [f".{name}({side}_{name})" for _, name in outputs]
    # Flattened names such as u_core.head_q or queue_q[1] need escaping
    connections += [f".\\{name} ({side}_{labels[name]})" for name in registers]
    print(f"  {side} u_{side} (" + ", ".join(connections) + ");")
print("  always @* begin")
for _, name in outputs:
    print(f"    differs_{name}: assert (gold_{name} == gate_{name});")
for name in registers:
    same = f"gold_{labels[name]} == gate_{labels[name]}"
    if name in guards:
        same = f"gold_{labels[guards[name]]} || {same}"
    print(f"    {labels[name]}: assert ({same});")
print("    out_of_reset: cover (running_q == 2'b11);")
print("  end")
print("endmodule")
EOF

write_sby() {
  cat << EOF
[options]
mode $1
depth $2
$([ "$1" = bmc ] && echo "skip $3")

[engines]
smtbmc yices

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal miter.sv
prep -top prove_miter
chformal -$([ "$1" = bmc ] && echo cover || echo assert) -remove

[files]
$work/gold.il
$work/gate.il
$work/miter.sv
EOF
}

status_of() {
  for status in PASS FAIL UNKNOWN TIMEOUT ERROR; do
    [ -f "$1/$status" ] && { echo $status; return; }
  done
  echo none
}

# The miter must be able to leave reset at all, or every assertion after it
# would hold for want of a trace
write_sby cover 4 > reach.sby
timeout -k 10 "$(left)" sby -f reach.sby > reach.out 2>&1
if [ "$(status_of reach)" != PASS ]; then
  echo "prove: $id reach check $(status_of reach), see $work/reach/logfile.txt"
  exit 3
fi

# Sequential miter for ABC
cat > aig.ys << EOF
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal miter.sv
prep -top prove_miter
chformal -cover -remove
flatten
async2sync
miter -assert -flatten prove_miter proof
hierarchy -top proof
$(miter_aiger_script proof proof.aig)
EOF
timeout -k 10 "$(left)" yosys -q -l aig.log aig.ys > /dev/null 2>&1 ||
  { echo "prove: $id AIGER export failed, see $work/aig.log"; exit 3; }

counts=$(miter_inputs_match gold.ports proof.aig) || {
  read -r aig_inputs port_bits <<< "$counts"
  echo "prove: $id miter has $aig_inputs inputs for $port_bits port bits, see $work/aig.log"
  exit 3
}

# A counterexample found by ABC on the merged miter is replayed step by step
# with the per-output assertions, to name the output that differs
report_difference() {
  write_sby bmc $(($1 + 1)) "$1" > trace.sby
  timeout -k 10 "$(left)" sby -f trace.sby > trace.out 2>&1
  signal=$(grep -o 'failed assertion prove_miter.differs_[A-Za-z0-9_]*' trace/logfile.txt 2>/dev/null |
    sed 's/.*differs_//' | sort -u | paste -sd ' ')
  register=$(grep -o 'failed assertion prove_miter.kept_[A-Za-z0-9_]*' trace/logfile.txt 2>/dev/null |
    sed 's/.*kept_//' | sort -u | paste -sd ' ')

  # A broken invariant is no difference at the ports
  if [ "$(status_of trace)" = FAIL ] && [ -z "$signal" ] && [ -n "$register" ]; then
    echo "$id not proved in $top: the invariant fails at step $1, where $register differs" \
      "and no output does (trace in $work/trace/engine_0)"
    exit 2
  fi
  if [ "$(status_of trace)" != FAIL ] || [ -z "$signal" ]; then
    echo "prove: $id ABC found a difference at step $1, and replaying it gave $(status_of trace)," \
      "see $work/trace/logfile.txt"
    exit 3
  fi
  echo "$id not equivalent in $top: $signal differs at step $1, where step 0 is the reset" \
    "cycle (trace in $work/trace/engine_0)"
  exit 1
}

# Unbounded proof
# ABC's dprove merges equivalent registers by induction from the initial
# state and tries interpolation and PDR on what is left. Only its verdict that
# the networks are equivalent counts as a proof. It gets two thirds of the
# time left, and a bounded search on the same miter gets the rest.
budget=$(( $(left) * 2 / 3 ))
if [ "$budget" -gt 30 ]; then
  timeout -k 10 "$budget" yosys-abc -c "read_aiger proof.aig; print_stats; dprove -v -T $((budget - 20))" \
    > dprove.log 2>&1
  if grep -qi "networks are equivalent" dprove.log; then
    method="ABC dprove"
    [ -n "$invariant" ] && method="$method, invariant $(realpath --relative-to="$root" "$invariant")"
    echo "$id equivalent in $top (proved by prove.sh: miter from reset, $method)"
    exit 0
  fi
  frame=$(grep -o 'was asserted in frame [0-9]*' dprove.log | head -n 1 | grep -o '[0-9]*$')
  [ -n "$frame" ] && report_difference "$frame"
fi

# Bounded search
rest=$(left)
[ "$rest" -gt 10 ] || rest=10
timeout -k 10 "$rest" yosys-abc -c "read_aiger proof.aig; bmc3 -v -F $depth -T $((rest - 5))" \
  > bmc.log 2>&1
frame=$(grep -o 'was asserted in frame [0-9]*' bmc.log | head -n 1 | grep -o '[0-9]*$')
[ -n "$frame" ] && report_difference "$frame"
if grep -qi "networks are not equivalent" dprove.log 2>/dev/null && [ -n "$invariant" ]; then
  echo "$id not proved in $top: dprove found a failing assertion that the bounded search did" \
    "not reach, and it may be the invariant, see $work/dprove.log"
  exit 2
fi
if grep -qi "networks are not equivalent" dprove.log 2>/dev/null; then
  echo "$id not equivalent in $top: dprove found a difference that the bounded search did" \
    "not reach, see $work/dprove.log"
  exit 1
fi
# ABC states the frames it finished, and a search stopped from outside leaves
# only its progress lines
bound=$(grep -o 'No output asserted in [0-9]* frames' bmc.log | grep -o '[0-9]*')
if [ -z "$bound" ]; then
  last=$(grep -oE '^ *[0-9]+ [+-] :' bmc.log | tail -n 1 | grep -oE '[0-9]+')
  bound=$(( ${last:--1} + 1 ))
fi
echo "$id not proved in $top: bounded to $bound cycles, not proved (dprove" \
  "undecided in $(( budget / 60 )) minutes), see $work/dprove.log and $work/bmc.log"
exit 2
