# Epoch handover through the timebase, reconfiguration and configuration units
# prove: every property, unbounded by k-induction
# cover: reach, with a lead of 8 ticks and D_fe of 0 so a switch completes early,
# and FINE_EN set in bank 0 after reset
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 50
# At least three times the longest time of prove in a loaded eight-core run
timeout 900

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS --top mel_ho_formal mel_pkg.sv mel_fifo.sv mel_tmr_reg.sv mel_timebase.sv mel_reconfig.sv mel_hot_timer.sv mel_config.sv mel_ho_props.sv mel_ho_dut.sv mel_ho_formal.sv
cover: read_slang -D SYNTHESIS -G SWITCH_LEAD=8 -G RESET_DFE=0 -G RESET_FINE=1 --top mel_ho_formal mel_pkg.sv mel_fifo.sv mel_tmr_reg.sv mel_timebase.sv mel_reconfig.sv mel_hot_timer.sv mel_config.sv mel_ho_props.sv mel_ho_dut.sv mel_ho_formal.sv
prep -top mel_ho_formal
cover: chformal -assert -remove

[files]
../../rtl/mel_pkg.sv
../../rtl/prim/mel_fifo.sv
../../rtl/prim/mel_tmr_reg.sv
../../rtl/mel_timebase.sv
../../rtl/mel_reconfig.sv
../../rtl/mel_hot_timer.sv
../../rtl/mel_config.sv
mel_ho_props.sv
mel_ho_dut.sv
mel_ho_formal.sv
