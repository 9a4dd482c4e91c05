[tasks]
credit prove
order prove
window prove
numbers prove
hz_prove prove
bmc
horizon
cover

[options]
prove: mode prove
credit: depth 3
order: depth 6
window: depth 6
numbers: depth 10
hz_prove: depth 8
bmc: mode bmc
bmc: depth 40
horizon: mode bmc
horizon: depth 24
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
bmc: abc bmc3
horizon: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS --top mel_vt_formal mel_pkg.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_self.sv mel_vt_slicer.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_formal.sv
~bmc: read_slang -D SYNTHESIS -D MEL_VT_BANK_SET --top mel_vt_formal mel_pkg.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_self.sv mel_vt_slicer.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_formal.sv
prep -top mel_vt_formal
bmc: chformal -assert -remove mel_vt_formal/u_props.*a_horizon_*
prove: chformal -cover -remove
credit: select -set keep mel_vt_formal/u_props.g_credit* mel_vt_formal/u_props.g_inv_credit* mel_vt_formal/u_props.a_inv_bcast_gap %%
credit: cutpoint mel_vt_formal/dut.complete_d_q mel_vt_formal/dut.stage_d_q
order: select -set keep mel_vt_formal/u_props.a_bcast_in_order mel_vt_formal/u_props.a_start_oldest mel_vt_formal/u_props.a_alloc_free_slot mel_vt_formal/u_props.a_done_frees_built mel_vt_formal/u_props.a_offer_after_ne mel_vt_formal/u_props.a_runs_frozen mel_vt_formal/u_props.a_slot_field_range mel_vt_formal/u_props.a_inv_* mel_vt_formal/u_props.g_inv_slot* mel_vt_formal/u_props.g_inv_ne_pipe* %%
order: cutpoint mel_vt_formal/dut.complete_d_q
window: cutpoint mel_vt_formal/dut.complete_d_q
numbers: cutpoint mel_vt_formal/dut.complete_d_q mel_vt_formal/horizon
window: select -set keep mel_vt_formal/u_props.g_window* mel_vt_formal/u_props.a_bcast_in_order mel_vt_formal/u_props.a_start_oldest mel_vt_formal/u_props.a_alloc_free_slot mel_vt_formal/u_props.a_done_frees_built mel_vt_formal/u_props.a_offer_after_ne mel_vt_formal/u_props.a_slot_field_range mel_vt_formal/u_props.a_inv_* mel_vt_formal/u_props.g_inv_slot* mel_vt_formal/u_props.g_inv_ne_pipe* %%
numbers: select -set keep mel_vt_formal/u_props.a_run_only_has_run mel_vt_formal/u_props.a_enter_number mel_vt_formal/u_props.a_event_number mel_vt_formal/u_props.g_run* mel_vt_formal/u_props.a_inv_* mel_vt_formal/u_props.g_inv_slot* mel_vt_formal/u_props.g_inv_ne_pipe* mel_vt_formal/u_props.a_offer_after_ne mel_vt_formal/u_props.a_start_oldest mel_vt_formal/u_props.a_done_frees_built mel_vt_formal/u_props.a_runs_frozen mel_vt_formal/u_props.a_slot_field_range mel_vt_formal/a_inv_tag_walk mel_vt_formal/a_val_spacing_legal %%
hz_prove: select -set keep mel_vt_formal/u_props.*a_horizon_* %%
horizon: select -set keep mel_vt_formal/u_props.*a_horizon_* %%
prove: chformal -assert -remove mel_vt_formal/* @keep %d
horizon: chformal -assert -remove mel_vt_formal/* @keep %d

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
