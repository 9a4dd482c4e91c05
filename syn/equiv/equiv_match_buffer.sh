#!/usr/bin/env bash
# Match core of the working tree against that of a reference commit, at the
# depth and payload width of the DC buffer and of the strip group
# Usage: syn/equiv/equiv_match_buffer.sh [--fault] [--minutes M] <reference commit> <build folder>
set -u

fault=0
minutes=20
args=()
while [ $# -gt 0 ]; do
  case $1 in
    --fault) fault=1; shift ;;
    --minutes) minutes=$2; shift 2 ;;
    -*) echo "equiv: unknown option $1"; exit 3 ;;
    *) args+=("$1"); shift ;;
  esac
done
[ ${#args[@]} -eq 2 ] || { sed -n '4p' "$0"; exit 3; }
reference=${args[0]}

root=$PWD
[ -f rtl/mel.f ] || { echo "equiv: run from the top of the repository"; exit 3; }
for tool in git yosys yosys-abc timeout; do
  command -v $tool > /dev/null || { echo "equiv: $tool not found"; exit 3; }
done
source "$root/syn/equiv/miter.sh" || { echo "equiv: no syn/equiv/miter.sh"; exit 3; }
ulimit -v $(( 8 * 1024 * 1024 ))

work=$(realpath -m "${args[1]}")
rm -rf "$work"
mkdir -p "$work/reference" "$work/current"
git rev-parse --verify --quiet "$reference^{commit}" > /dev/null ||
  { echo "equiv: commit $reference is not in this clone"; exit 3; }
git archive "$reference" rtl | tar -x -C "$work/reference" || { echo "equiv: no rtl/ in $reference"; exit 3; }
cp -r rtl "$work/current/"

# Test fault
# A write no longer clears the far-candidate bits of its place in the copy
# of the working tree, so the check must report unequal.
if [ $fault -eq 1 ]; then
  target=$work/current/rtl/mel_match_buffer.sv
  sed -i 's/ | far_noted\[s\]) \& ~write_place;/ | far_noted[s]);/' "$target"
  cmp -s "$target" rtl/mel_match_buffer.sv && { echo "equiv: the test fault found no line to change"; exit 3; }
fi

# The wrapper takes the depth and payload width of each from the package
status=0
for build in "dc 0" "sg 1"; do
  set -- $build
  name=$1
  dir=$work/$name
  mkdir -p "$dir"
  for side in reference current; do
    sources="$work/$side/rtl/mel_pkg.sv $work/$side/rtl/prim/mel_prio_enc.sv $work/$side/rtl/mel_match_buffer.sv"
    cat > "$dir/$side.ys" << YS
read_slang -D SYNTHESIS --ignore-assertions -G STRIPS=$2 --top mel_match_buffer_flat $sources $root/syn/equiv/mel_match_buffer_flat.sv
$(miter_side_script mel_match_buffer_flat $side $dir/$side.ports)
write_rtlil $dir/$side.il
YS
    timeout $(( minutes * 60 )) yosys -q -l "$dir/$side.log" "$dir/$side.ys" > /dev/null ||
      { echo "equiv $name: yosys failed on the $side side, see $dir/$side.log"; exit 3; }
  done
  sed -i '/^module /d' "$dir/reference.ports" "$dir/current.ports"
  cmp -s "$dir/reference.ports" "$dir/current.ports" ||
    { echo "equiv $name: the two sides have different ports"; exit 3; }
  cat > "$dir/miter.ys" << YS
read_rtlil $dir/reference.il
read_rtlil $dir/current.il
miter -equiv -flatten reference current miter
hierarchy -top miter
select -assert-count 1 miter/o:*
async2sync
$(miter_aiger_script miter $dir/miter.aig)
YS
  timeout $(( minutes * 60 )) yosys -q -l "$dir/miter.log" "$dir/miter.ys" > /dev/null ||
    { echo "equiv $name: the miter failed, see $dir/miter.log"; exit 3; }
  miter_inputs_match "$dir/reference.ports" "$dir/miter.aig" > /dev/null ||
    { echo "equiv $name: a register of the miter does not start at zero"; exit 3; }
  started=$(date +%s)
  timeout $(( minutes * 60 + 30 )) yosys-abc -c "read_aiger $dir/miter.aig; print_stats; dprove -v -T $(( minutes * 60 ))" \
    > "$dir/dprove.out" 2>&1
  seconds=$(( $(date +%s) - started ))
  if grep -qi "networks are equivalent" "$dir/dprove.out"; then
    echo "equiv-match-buffer $name: equal (ABC dprove), working tree against $reference, $seconds s"
  elif grep -q 'was asserted in frame' "$dir/dprove.out"; then
    echo "equiv-match-buffer $name: UNEQUAL, working tree against $reference$([ $fault -eq 1 ] && echo ' with the test fault'), $seconds s"
    status=1
  else
    echo "equiv-match-buffer $name: UNDECIDED or failed, see $dir/dprove.out"
    exit 2
  fi
done
exit $status
