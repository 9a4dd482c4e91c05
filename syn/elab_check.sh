#!/usr/bin/env bash
# Yosys elaboration check: no latch, loop, undriven or multiply driven net
set -euo pipefail

size=$1
out=$2
shift 2

case $size in
  full) params="" ;;
  small) params="-G NUM_DC=8 -G NUM_SG=2" ;;
  *) echo "unknown size $size" >&2; exit 2 ;;
esac

log=$out/elab_$size.log
yosys -q -l "$log" -p "
  read_slang --top mel_top $params $*
  hierarchy -check -top mel_top
  proc
  opt_clean
  check -assert -noinit -nolatches
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
" >/dev/null

if grep -Eq "Warning|ERROR" "$log"; then
  grep -E "Warning|ERROR" "$log" >&2
  echo "elab $size: FAIL" >&2
  exit 1
fi
echo "elab $size: PASS"
