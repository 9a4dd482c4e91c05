# Yosys synthesis of one top against the ASAP7 slow-corner liberty
yosys -import

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set comb_libs [list]
foreach group {AO INVBUF OA SIMPLE} {
  lappend comb_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}

set lib_args [list -liberty $seq_lib]
foreach lib $comb_libs {
  lappend lib_args -liberty $lib
}
set dont_use [list -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*]

# Cell views, so check sees the pin directions of mapped cells
foreach lib [concat [list $seq_lib] $comb_libs] {
  read_liberty -lib $lib
}

# Elaborate
set params [list]
foreach {name value} $::env(SYNTH_PARAMS) {
  lappend params -G $name=$value
}
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --top $top {*}$params {*}$::env(SYNTH_FILES)
hierarchy -check -top $top

# Keep the triplicated copies
# The copies of a voted register load the same value, so opt_merge would fold
# them into one flop and leave the voter with nothing to vote on.
if { [regexp {mel_tmr_reg} [tee -q -s result.string ls]] } {
  setattr -set keep 1 {mel_tmr_reg*/t:*dff*}
}

# Generic synthesis, hierarchy kept for per-unit figures
synth -top $top -noabc
opt_clean -purge

# Name every flop after the bits it drives
# Timing reports then show register names, and the netlist tests find the
# three copies of configuration bit b as copy_q[N]_reg with N = copy * width
# + b in the voted register.
yosys rename -wire -suffix _reg t:*DFF*

# Map to cells
dfflibmap -liberty $seq_lib {*}$dont_use
opt -purge
# ABC drive and load as in the flow's asap7 platform
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc {*}$lib_args {*}$dont_use -constr $out/abc.constr -D 3000
setundef -zero
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Reports and netlist
tee -q -o $out/check.txt check -mapped
tee -q -o $out/stat.txt stat -top $top {*}$lib_args
tee -q -o $out/stat.json stat -json -top $top {*}$lib_args
write_verilog -noattr -noexpr $out/netlist.v
