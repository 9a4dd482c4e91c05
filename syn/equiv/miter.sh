# Yosys steps shared by the miters of syn/equiv/equiv.sh and dv/mutants/prove.sh, sourced by both

# One side after read_slang
# Every module under the top is flattened into it, so nothing is a black box,
# and memories become flip-flops for ABC. setundef gives every flip-flop an
# initial value of zero and reads any x constant as zero. The side is renamed
# and its ports written to the ports file.
miter_side_script() {
  local top=$1 side=$2 ports=$3
  cat << EOF
hierarchy -top $top
prep -top $top
flatten
memory_map
opt_clean
chformal -remove
setundef -zero -init
select -assert-none t:\$assert t:\$assume t:\$cover t:\$mem* t:\$anyseq t:\$anyconst
rename $top $side
hierarchy -top $side
select -assert-mod-count 1 *
tee -q -o $ports portlist $side
EOF
}

# Miter to AIGER
# Every flip-flop must be a rising-edge one on the shared clock, because
# formalff then lets them all step together. An indexed read that techmap
# expands leaves x constants for the out-of-range indices, and those read as
# zero too.
miter_aiger_script() {
  local miter=$1 aiger=$2
  cat << EOF
techmap
dffunmap
opt_clean
select -assert-none $miter/t:\$_*DFF* $miter/t:\$_DFF_P_ %d
select -assert-none $miter/t:\$_*LATCH* $miter/t:\$_SR_* $miter/t:\$_FF_
select -assert-max 1 $miter/t:\$_DFF_P_ %x:+[C] $miter/t:\$_DFF_P_ %d
formalff -clk2ff
aigmap
opt_clean
select -assert-none $miter/t:\$assert $miter/t:\$assume $miter/t:\$anyseq $miter/t:\$anyconst
select -assert-none $miter/t:* $miter/t:\$_AND_ $miter/t:\$_NOT_ $miter/t:\$_FF_ $miter/t:\$scopeinfo %u %u %u %d
setundef -zero
write_aiger -zinit $aiger
EOF
}

# write_aiger adds an input for every flip-flop bit without an initial value,
# so an AIGER file with more inputs than the port bits holds a register that
# did not start at zero. Prints both counts and fails when they differ.
miter_inputs_match() {
  local ports=$1 aiger=$2 port_bits aiger_inputs
  port_bits=$(awk '$1 == "input" { sub(/^\[/, "", $2); split($2, range, ":"); bits += range[1] + 1 }
    END { print bits }' "$ports")
  aiger_inputs=$(head -n 1 "$aiger" | cut -d ' ' -f 3)
  echo "$aiger_inputs $port_bits"
  [ -n "$aiger_inputs" ] && [ "$aiger_inputs" = "$port_bits" ]
}
