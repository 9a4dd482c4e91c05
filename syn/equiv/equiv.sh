#!/usr/bin/env bash
# One unit of the working tree against the same unit of a reference commit
# Usage: syn/equiv/equiv.sh --unit strip-group|match-buffer [--fault] [--minutes M] [--memory-gb G] <reference commit> <build folder>
set -u

unit=
fault=0
minutes=
memory_gb=8
args=()
while [ $# -gt 0 ]; do
  case $1 in
    --unit) unit=${2-}; shift 2 || shift ;;
    --fault) fault=1; shift ;;
    --minutes) minutes=${2-}; shift 2 || shift ;;
    --memory-gb) memory_gb=${2-}; shift 2 || shift ;;
    -*) echo "equiv: unknown option $1"; exit 3 ;;
    *) args+=("$1"); shift ;;
  esac
done
[ ${#args[@]} -eq 2 ] || { sed -n '3p' "$0"; exit 3; }
reference=${args[0]}

root=$PWD
[ -f rtl/mel.f ] || { echo "equiv: run from the top of the repository"; exit 3; }
for tool in git yosys yosys-abc timeout /usr/bin/time; do
  command -v $tool > /dev/null || { echo "equiv: $tool not found"; exit 3; }
done
source "$root/syn/equiv/miter.sh" || { echo "equiv: no syn/equiv/miter.sh"; exit 3; }

# Units
builds=()
build_params=()
case $unit in
  strip-group)
    top=mel_strip_group_flat
    unit_files() { cat rtl/mel.f; }

    # The prompt OR loses its mask, so a masked strip still raises prompt_o
    fault_file=rtl/mel_strip_group.sv
    fault_edit='s/strip_prompt_i & ~prompt_mask_bits;/strip_prompt_i;/'
    minutes=${minutes:-30}

    # The layout configuration gives a unit its top parameters as name and
    # value pairs. The wrapper passes SRC_ID on and the strip group's other
    # parameters keep their defaults, so any other name stops the check.
    query="unit-setup: ; @echo '\$(VERILOG_TOP_PARAMS)'"
    layout=$(make -s --no-print-directory -f syn/pnr/config.mk UNIT=mel_strip_group \
      PROJECT_ROOT="$root" --eval "$query" unit-setup) ||
      { echo "equiv: cannot read the strip group's parameters from syn/pnr/config.mk"; exit 3; }
    params=()
    set -- $layout
    while [ $# -ge 2 ]; do
      [ "$1" = SRC_ID ] || { echo "equiv: the layout sets $1, which the wrapper does not pass on"; exit 3; }
      params+=("-G $1=$2")
      shift 2
    done
    [ $# -eq 0 ] || { echo "equiv: odd parameter list '$layout' in syn/pnr/config.mk"; exit 3; }
    builds=("")
    build_params=("${params[*]}")
    ;;
  match-buffer)
    top=mel_match_buffer_flat
    unit_files() { echo rtl/mel_pkg.sv rtl/prim/mel_prio_enc.sv rtl/mel_match_buffer.sv; }

    # A write no longer clears the far-candidate bits of its place
    fault_file=rtl/mel_match_buffer.sv
    fault_edit='s/ | far_noted\[s\]) \& ~write_place;/ | far_noted[s]);/'
    minutes=${minutes:-20}

    # The wrapper takes the depth and payload width of each from the package
    builds=(dc sg)
    build_params=("-G STRIPS=0" "-G STRIPS=1")
    ;;
  *) sed -n '3p' "$0"; exit 3 ;;
esac
[[ $minutes =~ ^[1-9][0-9]*$ && $memory_gb =~ ^[1-9][0-9]*$ ]] ||
  { echo "equiv: --minutes and --memory-gb take whole numbers"; exit 3; }

started=$(date +%s)
deadline=$(( started + minutes * 60 ))
mark=$started
label=equiv-$unit

# Every step stops at the memory limit instead of pushing the machine into swap
ulimit -v $(( memory_gb * 1024 * 1024 ))

# Each build reports its own time and the peak memory of its steps
result() {
  echo "$label: $1, working tree against $reference$([ $fault -eq 1 ] && echo ' with the test fault'), $(( $(date +%s) - mark )) s, peak $(peak) MB"
  mark=$(date +%s)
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
  cat "$dir"/*.rss 2>/dev/null | sort -n | tail -n 1 | awk '{ peak = $1 } END { printf "%d", peak / 1024 }'
}

# One step under the time and memory limits, with its peak memory kept
step() {
  local name=$1
  shift
  /usr/bin/time -f %M -o "$dir/$name.rss" timeout -k 10 "$(left)" "$@" > "$dir/$name.out" 2>&1
}

# A failed step says whether it ran out of time or memory
step_failed() {
  local name=$1 status=$2
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    fail "$name timed out after $minutes minutes"
  elif grep -qiE "bad_alloc|out of memory|cannot allocate" "$dir/$name.out"; then
    fail "$name went past the ${memory_gb} GB limit, see $dir/$name.out"
  fi
  fail "$name failed with status $status, see $dir/$name.out"
}

work=$(realpath -m "${args[1]}")
dir=$work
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
# The edit goes into the copy of the working tree only, and the check must
# then report unequal. A fault line that is gone stops the run rather than
# check an unchanged tree.
if [ $fault -eq 1 ]; then
  target=$work/current/$fault_file
  sed -i "$fault_edit" "$target" || fail "no $fault_file for the test fault"
  cmp -s "$target" "$fault_file" && fail "the test fault found no line to change"
fi

status=0
for index in "${!builds[@]}"; do
  name=${builds[index]}
  label=equiv-$unit${name:+ $name}
  dir=$work${name:+/$name}
  mkdir -p "$dir"

  # Each side
  # Every flip-flop starts at zero on both sides, and reset is a free input
  # like any other.
  for side in reference current; do
    tree=$work/$side
    files=$(cd "$tree" && unit_files) || fail "no file list of the $unit in the $side tree"
    sources=$(for file in $files; do printf '%s ' "$tree/$file"; done)
    cat > "$dir/$side.ys" << EOF
read_slang -D SYNTHESIS --ignore-assertions ${build_params[index]} --top $top $sources $root/syn/equiv/$top.sv
$(miter_side_script $top $side $dir/$side.ports)
write_rtlil $dir/$side.il
EOF
    step "$side" yosys -l "$dir/$side.log" "$dir/$side.ys" || step_failed "$side" $?
  done
  sed -i '/^module /d' "$dir/reference.ports" "$dir/current.ports"
  cmp -s "$dir/reference.ports" "$dir/current.ports" ||
    fail "the two wrappers have different ports, see $dir/*.ports"

  # Miter
  # miter -equiv compares every output of the two sides and raises one
  # trigger on any difference.
  cat > "$dir/miter.ys" << EOF
read_rtlil $dir/reference.il
read_rtlil $dir/current.il
miter -equiv -flatten reference current miter
hierarchy -top miter
select -assert-count 1 miter/o:*
async2sync
$(miter_aiger_script miter $dir/miter.aig)
EOF
  step miter yosys -l "$dir/miter.log" "$dir/miter.ys" || step_failed miter $?

  counts=$(miter_inputs_match "$dir/reference.ports" "$dir/miter.aig") || {
    read -r aig_inputs port_bits <<< "$counts"
    fail "the miter has $aig_inputs inputs for $port_bits port bits, see $dir/miter.log"
  }

  # Proof
  # dprove merges equivalent registers by induction from the zero state and
  # tries interpolation and PDR on what is left. Only its verdict that the
  # networks are equivalent counts as a proof.
  budget=$(left)
  [ "$budget" -gt 30 ] || fail "no time left for the proof"
  proof_started=$(date +%s)
  step dprove yosys-abc -c "read_aiger $dir/miter.aig; print_stats; dprove -v -T $(( budget - 20 ))"
  proved=$?
  proof="ABC dprove in $(( $(date +%s) - proof_started )) s"
  if grep -qi "networks are equivalent" "$dir/dprove.out"; then
    result "equal ($proof)"
    continue
  fi
  frame=$(grep -o 'was asserted in frame [0-9]*' "$dir/dprove.out" | head -n 1 | grep -o '[0-9]*$')
  if [ -n "$frame" ]; then
    result "UNEQUAL ($proof, an output differs in frame $frame, where frame 0 starts from zero)"
    status=1
    continue
  fi
  [ $proved -eq 0 ] || step_failed dprove $proved
  result "UNDECIDED ($proof, see $dir/dprove.out)"
  exit 2
done
exit $status
