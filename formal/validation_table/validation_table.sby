# Validation table at four slots: induction where it converges, bounded runs and their reach
[tasks]
credit prove free
order prove free cut
numbers prove layered cut
horizon banks
hz_prove prove layered banks
cover banks

[options]
prove: mode prove
credit: depth 3
order: depth 6
numbers: depth 3
hz_prove: depth 6
horizon: mode bmc
horizon: depth 21
cover: mode cover
cover: depth 34
credit: timeout 120
order: timeout 300
numbers: timeout 900
horizon: timeout 400
hz_prove: timeout 1200
cover: timeout 1200

[engines]
free: smtbmc yices
layered: smtbmc bitwuzla
horizon: smtbmc bitwuzla
cover: smtbmc yices

[script]
free: read_slang -D SYNTHESIS --top mel_vt_formal mel_pkg.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_self.sv mel_vt_slicer.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
numbers: read_slang -D SYNTHESIS -D MEL_VT_BANK_SET -D MEL_VT_RUN_BOUND --top mel_vt_formal mel_pkg.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_self.sv mel_vt_slicer.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
banks: read_slang -D SYNTHESIS -D MEL_VT_BANK_SET --top mel_vt_formal mel_pkg.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_self.sv mel_vt_slicer.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
prep -top mel_vt_formal
prove: chformal -cover -remove
horizon: chformal -cover -remove
layered: chformal -early
credit: select -set keep mel_vt_formal/dut.u_vt_props.g_credit* mel_vt_formal/dut.u_vt_props.g_inv_credit* mel_vt_formal/dut.u_vt_props.a_inv_bcast_gap %%
order: select -set keep mel_vt_formal/dut.u_vt_props.a_bcast_in_order mel_vt_formal/dut.u_vt_props.g_window* mel_vt_formal/dut.u_vt_props.a_start_oldest mel_vt_formal/dut.u_vt_props.a_alloc_free_slot mel_vt_formal/dut.u_vt_props.a_done_frees_built mel_vt_formal/dut.u_vt_props.a_offer_after_ne mel_vt_formal/dut.u_vt_props.a_runs_frozen mel_vt_formal/dut.u_vt_props.a_slot_field_range mel_vt_formal/dut.u_vt_props.a_inv_pointers mel_vt_formal/dut.u_vt_props.a_inv_ring mel_vt_formal/dut.u_vt_props.a_inv_building mel_vt_formal/dut.u_vt_props.a_inv_bcast_gap mel_vt_formal/dut.u_vt_props.g_inv_slot* mel_vt_formal/dut.u_vt_props.g_inv_ne_pipe* %%
layered: select -set order mel_vt_formal/dut.u_vt_props.a_bcast_in_order mel_vt_formal/dut.u_vt_props.g_window* mel_vt_formal/dut.u_vt_props.a_start_oldest mel_vt_formal/dut.u_vt_props.a_alloc_free_slot mel_vt_formal/dut.u_vt_props.a_done_frees_built mel_vt_formal/dut.u_vt_props.a_offer_after_ne mel_vt_formal/dut.u_vt_props.a_runs_frozen mel_vt_formal/dut.u_vt_props.a_slot_field_range mel_vt_formal/dut.u_vt_props.a_inv_pointers mel_vt_formal/dut.u_vt_props.a_inv_ring mel_vt_formal/dut.u_vt_props.a_inv_building mel_vt_formal/dut.u_vt_props.a_inv_bcast_gap mel_vt_formal/dut.u_vt_props.g_inv_slot* mel_vt_formal/dut.u_vt_props.g_inv_ne_pipe* %%
layered: chformal -assert -assert2assume @order
numbers: select -set keep mel_vt_formal/dut.u_vt_props.a_run_only_has_run mel_vt_formal/dut.u_vt_props.a_enter_number mel_vt_formal/dut.u_vt_props.a_event_number mel_vt_formal/dut.u_vt_props.g_run* mel_vt_formal/dut.u_vt_props.a_inv_offer mel_vt_formal/dut.u_vt_props.a_inv_numbers mel_vt_formal/a_inv_* mel_vt_formal/a_val_spacing_legal %%
horizon: select -set keep mel_vt_formal/dut.u_vt_props.*a_horizon_* %%
hz_prove: select -set keep mel_vt_formal/dut.u_vt_props.*a_horizon_* mel_vt_formal/a_hz_* mel_vt_formal/*a_hz_* mel_vt_formal/a_inv_val_pipe mel_vt_formal/a_inv_val_pending mel_vt_formal/a_inv_self_spacing %%
credit: cutpoint mel_vt_formal/dut.complete_d_q mel_vt_formal/dut.stage_d_q
cut: cutpoint mel_vt_formal/dut.complete_d_q mel_vt_formal/horizon mel_vt_formal/dut.val_start_q mel_vt_formal/dut.self_start mel_vt_formal/dut.slice_start mel_vt_formal/dut.slice_valid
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
mel_vt_bind.sv
mel_vt_formal.sv
