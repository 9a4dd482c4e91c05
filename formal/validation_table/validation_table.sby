# Validation table at two sources, bounded from reset (22 cycles)
# bmc: free configuration, every check but the horizon ones
# horizon: banks drawn from a set of four, every check
[tasks]
bmc
horizon
cover

[options]
bmc: mode bmc
bmc: depth 22
horizon: mode bmc
horizon: depth 22
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
horizon: abc bmc3
cover: smtbmc yices

[script]
horizon: read_slang -D SYNTHESIS -D MEL_VT_BANK_SET --top mel_vt_formal mel_pkg.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_self.sv mel_vt_slicer.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_formal.sv
~horizon: read_slang -D SYNTHESIS --top mel_vt_formal mel_pkg.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_self.sv mel_vt_slicer.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_formal.sv
prep -top mel_vt_formal
bmc: chformal -assert -remove mel_vt_formal/u_props.*a_horizon_*

[files]
../../rtl/mel_pkg.sv
../../rtl/mel_timebase.sv
../../rtl/mel_vt_horizon.sv
../../rtl/mel_vt_self.sv
../../rtl/mel_vt_slicer.sv
../../rtl/mel_reconfig.sv
../../rtl/mel_validation_table.sv
mel_vt_props.sv
mel_vt_formal.sv
