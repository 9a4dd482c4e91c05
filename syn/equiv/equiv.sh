#!/usr/bin/env bash
# Strip group of the working tree against the strip group of a reference commit
# Usage: syn/equiv/equiv.sh [--fault] [--minutes M] [--memory-gb G] <reference commit> <build folder>
set -u

fault=0
minutes=30
memory_gb=8
args=()
while [ $# -gt 0 ]; do
  case $1 in
    --fault) fault=1; shift ;;
    --minutes) minutes=$2; shift 2 ;;
    --memory-gb) memory_gb=$2; shift 2 ;;
    -*) echo "equiv: unknown option $1"; exit 3 ;;
    *) args+=("$1"); shift ;;
  esac
done
[ ${#args[@]} -eq 2 ] || { sed -n '3p' "$0"; exit 3; }
reference=${args[0]}

root=$PWD
[ -f rtl/mel.f ] || { echo "equiv: run from the top of the repository"; exit 3; }
for tool in git yosys yosys-abc /usr/bin/time; do
  command -v $tool > /dev/null || { echo "equiv: $tool not found"; exit 3; }
done
source "$root/syn/equiv/miter.sh" || { echo "equiv: no syn/equiv/miter.sh"; exit 3; }
started=$(date +%s)
deadline=$(( started + minutes * 60 ))

# Every step stops at the memory limit instead of pushing the machine into swap
ulimit -v $(( memory_gb * 1024 * 1024 ))

result() {
  echo "equiv-strip-group: $1, working tree against $reference$([ $fault -eq 1 ] && echo ' with the test fault'), $(( $(date +%s) - started )) s, peak $(peak) MB"
}

fail() {
  result "FAILED ($1)"
  exit 3
}

# timeout takes 0 as no limit, so the last second stays 1
left() {
  local seconds=$(( deadline - $(date +%s) ))
  echo $(( seconds > 0 ? seconds : 1 ))
}

peak() {
  cat "$work"/*.rss 2>/dev/null | sort -n | tail -n 1 | awk '{ peak = $1 } END { printf "%d", peak / 1024 }'
}

# One step under the time and memory limits, with its peak memory kept
step() {
  local name=$1
  shift
  /usr/bin/time -f %M -o "$work/$name.rss" timeout -k 10 "$(left)" "$@" > "$work/$name.out" 2>&1
}

# A failed step says whether it ran out of time or memory
step_failed() {
  local name=$1 status=$2
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    fail "$name timed out after $minutes minutes"
  elif grep -qiE "bad_alloc|out of memory|cannot allocate" "$work/$name.out"; then
    fail "$name went past the ${memory_gb} GB limit, see $work/$name.out"
  fi
  fail "$name failed with status $status, see $work/$name.out"
}

# Layout parameters
# The layout configuration gives a unit its top parameters as name and value
# pairs. The wrapper passes SRC_ID on and the strip group's other parameters
# keep their defaults, so any other name stops the check.
query="unit-setup: ; @echo '\$(VERILOG_TOP_PARAMS)'"
layout=$(make -s --no-print-directory -f syn/pnr/config.mk UNIT=mel_strip_group \
  PROJECT_ROOT="$root" --eval "$query" unit-setup) ||
  { echo "equiv: cannot read the strip group's parameters from syn/pnr/config.mk"; exit 3; }
params=()
set -- $layout
while [ $# -ge 2 ]; do
  [ "$1" = SRC_ID ] || { echo "equiv: the layout sets $1, which the wrapper does not pass on"; exit 3; }
  params+=("-G" "$1=$2")
  shift 2
done
[ $# -eq 0 ] || { echo "equiv: odd parameter list '$layout' in syn/pnr/config.mk"; exit 3; }

work=$(realpath -m "${args[1]}")
rm -rf "$work"
mkdir -p "$work/reference" "$work/current"

# Both trees
# The reference RTL comes from git, so a shallow clone or one without the
# commit fails here.
git rev-parse --verify --quiet "$reference^{commit}" > /dev/null ||
  fail "commit $reference is not in this clone, which needs its history"
git archive "$reference" rtl | tar -x -C "$work/reference" ||
  fail "no rtl/ in commit $reference"
cp -r rtl "$work/current/"

# Test fault
# The prompt OR loses its mask in the copy of the working tree, so a masked
# strip still raises prompt_o. The check must then report unequal.
if [ $fault -eq 1 ]; then
  target=$work/current/rtl/mel_strip_group.sv
  sed -i 's/strip_prompt_i & ~prompt_mask_bits;/strip_prompt_i;/' "$target"
  cmp -s "$target" rtl/mel_strip_group.sv && fail "the test fault found no line to change"
fi

# Each side
# Every flip-flop starts at zero on both sides, and reset is a free input
# like any other.
for side in reference current; do
  tree=$work/$side
  [ -f "$tree/rtl/mel.f" ] || fail "no rtl/mel.f in the $side tree"
  sources=$(sed "s|^|$tree/|" "$tree/rtl/mel.f" | tr '\n' ' ')
  cat > "$work/$side.ys" << EOF
read_slang -D SYNTHESIS --ignore-assertions ${params[*]} --top mel_strip_group_flat $sources $root/syn/equiv/mel_strip_group_flat.sv
$(miter_side_script mel_strip_group_flat $side $work/$side.ports)
write_rtlil $work/$side.il
EOF
  step "$side" yosys -l "$work/$side.log" "$work/$side.ys" || step_failed "$side" $?
done
sed -i '/^module /d' "$work/reference.ports" "$work/current.ports"
cmp -s "$work/reference.ports" "$work/current.ports" ||
  fail "the two wrappers have different ports, see $work/*.ports"

# Miter
# miter -equiv compares every output of the two sides and raises one trigger
# on any difference.
cat > "$work/miter.ys" << EOF
read_rtlil $work/reference.il
read_rtlil $work/current.il
miter -equiv -flatten reference current miter
hierarchy -top miter
select -assert-count 1 miter/o:*
async2sync
$(miter_aiger_script miter $work/miter.aig)
EOF
step miter yosys -l "$work/miter.log" "$work/miter.ys" || step_failed miter $?

counts=$(miter_inputs_match "$work/reference.ports" "$work/miter.aig") || {
  read -r aig_inputs port_bits <<< "$counts"
  fail "the miter has $aig_inputs inputs for $port_bits port bits, see $work/miter.log"
}

# Proof
# dprove merges equivalent registers by induction from the zero state and
# tries interpolation and PDR on what is left. Only its verdict that the
# networks are equivalent counts as a proof.
budget=$(left)
[ "$budget" -gt 30 ] || fail "no time left for the proof"
step dprove yosys-abc -c "read_aiger $work/miter.aig; print_stats; dprove -v -T $(( budget - 20 ))"
status=$?
if grep -qi "networks are equivalent" "$work/dprove.out"; then
  result "equal (ABC dprove)"
  exit 0
fi
frame=$(grep -o 'was asserted in frame [0-9]*' "$work/dprove.out" | head -n 1 | grep -o '[0-9]*$')
if [ -n "$frame" ]; then
  result "UNEQUAL (an output differs in frame $frame, where frame 0 starts from zero)"
  exit 1
fi
[ $status -eq 0 ] || step_failed dprove $status
result "UNDECIDED (see $work/dprove.out)"
exit 2
