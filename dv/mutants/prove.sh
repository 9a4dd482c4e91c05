#!/usr/bin/env bash
# Equivalence of one mutant with the unmutated design, by eqy
# Usage: dv/mutants/prove.sh <id> [<user file> <net> ...]
set -eu

id=$1
shift
table=dv/mutants/mutants.tsv
IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${file:-}" ] || { echo "no row $id"; exit 1; }

# A fault in a primitive is proved inside one of its users. The primitive is
# flattened into the user, and the nets given after the user's file are left
# out of the name matching, because the fault changes them on purpose.
user=${1:-$file}
[ $# -gt 0 ] && shift
unmatched=("$@")

root=$PWD
work=$root/build/prove/$id
[ "$user" != "$file" ] && work=$work-$(basename "$user" .sv)
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gate.sv"
python3 dv/mutants/apply.py "$work/gate.sv" "$line" "$old" "$new" --row "$id" --file "$file" > /dev/null

top=$(basename "$user" .sv)
others=$(grep -vx "$file" rtl/mel.f | sed "s|^|$root/|" | tr '\n' ' ')
below=$(grep -vx -e "$file" -e "$user" rtl/mel.f | grep -v mel_pkg | xargs -n1 basename | sed 's/\.sv$/*/' | tr '\n' ' ')

# Modules other than the mutated one and its user are the same on both
# sides, so they stay black boxes
for side in gold gate; do
  source_file=$root/$file
  [ $side = gate ] && source_file=$work/gate.sv
  cat << EOF
[$side]
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top $top $others $source_file
hierarchy -top $top
blackbox $below
prep -top $top
$([ "$user" != "$file" ] && echo "flatten; opt_clean")

EOF
done > "$work/$id.eqy"
if [ ${#unmatched[@]} -gt 0 ]; then
  echo "[match $top]"
  for net in "${unmatched[@]}"; do
    echo "gold-nomatch $net"
    echo "gate-nomatch $net"
  done
  echo
fi >> "$work/$id.eqy"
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
