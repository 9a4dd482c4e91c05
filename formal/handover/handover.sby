# Epoch handover
# core: timebase and reconfiguration unit with a free configuration whose
# live banks hold still, which the config task proves of the real unit.
# PDR decides the lock, refusal, toggle and reset timing checks. The switch
# timing and release checks do not converge and run bounded in core_bmc.
[tasks]
core
core_bmc
config
cover

[options]
core: mode prove
core_bmc: mode bmc
core_bmc: depth 60
config: mode prove
cover: mode cover
cover: depth 40

[engines]
core: abc pdr
core_bmc: abc bmc3
config: abc pdr
cover: smtbmc yices

[script]
core: read_slang -D SYNTHESIS -D MEL_HO_FREE_CFG --top mel_ho_formal mel_pkg.sv mel_fifo.sv mel_tmr_reg.sv mel_timebase.sv mel_reconfig.sv mel_config.sv mel_ho_props.sv mel_ho_formal.sv
core_bmc: read_slang -D SYNTHESIS -D MEL_HO_FREE_CFG --top mel_ho_formal mel_pkg.sv mel_fifo.sv mel_tmr_reg.sv mel_timebase.sv mel_reconfig.sv mel_config.sv mel_ho_props.sv mel_ho_formal.sv
config: read_slang -D SYNTHESIS --top mel_ho_formal mel_pkg.sv mel_fifo.sv mel_tmr_reg.sv mel_timebase.sv mel_reconfig.sv mel_config.sv mel_ho_props.sv mel_ho_formal.sv
cover: read_slang -D SYNTHESIS -D MEL_HO_FREE_CFG --top mel_ho_formal mel_pkg.sv mel_fifo.sv mel_tmr_reg.sv mel_timebase.sv mel_reconfig.sv mel_config.sv mel_ho_props.sv mel_ho_formal.sv
prep -top mel_ho_formal
core: chformal -assert -remove mel_ho_formal/u_props.a_locked_* mel_ho_formal/u_props.a_bus_* mel_ho_formal/u_props.a_switch_* mel_ho_formal/u_props.a_release_* mel_ho_formal/u_props.a_toggle_free_index
core_bmc: chformal -assert -remove mel_ho_formal/u_props.a_locked_* mel_ho_formal/u_props.a_lock_window mel_ho_formal/u_props.a_refusal_counted mel_ho_formal/u_props.a_one_toggle mel_ho_formal/u_props.a_reset_on_time mel_ho_formal/u_props.*a_live_bank_stable
config: chformal -assert -remove mel_ho_formal/u_props.a_bus_* mel_ho_formal/u_props.a_switch_* mel_ho_formal/u_props.a_reset_* mel_ho_formal/u_props.a_release_* mel_ho_formal/u_props.a_one_toggle mel_ho_formal/u_props.a_toggle_free_index

[files]
../../rtl/mel_pkg.sv
../../rtl/prim/mel_fifo.sv
../../rtl/prim/mel_tmr_reg.sv
../../rtl/mel_timebase.sv
../../rtl/mel_reconfig.sv
../../rtl/mel_config.sv
mel_ho_props.sv
mel_ho_formal.sv
