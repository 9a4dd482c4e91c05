#!/usr/bin/env bash
# Equivalence of one mutant with the unmutated module, by eqy
# Usage: dv/mutants/prove.sh <id>
set -eu

id=$1
table=dv/mutants/mutants.tsv
IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${file:-}" ] || { echo "no row $id"; exit 1; }

root=$PWD
work=$root/build/prove/$id
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gate.sv"
python3 dv/mutants/apply.py "$work/gate.sv" "$line" "$old" "$new" --row "$id" --file "$file" > /dev/null

top=$(basename "$file" .sv)
others=$(grep -vx "$file" rtl/mel.f | sed "s|^|$root/|" | tr '\n' ' ')
below=$(grep -vx "$file" rtl/mel.f | grep -v mel_pkg | xargs -n1 basename | sed 's/\.sv$/*/' | tr '\n' ' ')

# Modules below the mutated one are the same on both sides, so they stay
# black boxes and the proof covers the mutated module alone
for side in gold gate; do
  source_file=$root/$file
  [ $side = gate ] && source_file=$work/gate.sv
  cat << EOF
[$side]
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top $top $others $source_file
hierarchy -top $top
blackbox $below
prep -top $top

EOF
done > "$work/$id.eqy"
cat >> "$work/$id.eqy" << EOF
[strategy sat]
use sat
depth 5
EOF

cd "$work"
if eqy -f "$id.eqy" > eqy.log 2>&1; then
  echo "$id equivalent (eqy, sat strategy)"
else
  echo "$id not proven equivalent, see $work/eqy.log"
  exit 1
fi
