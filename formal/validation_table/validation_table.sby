# Validation table at four slots: induction proofs, a bounded run and the reach of the runs
[tasks]
credit prove free
far prove layered cut
order prove free cut
numbers prove layered cut
reject prove layered cut
horizon banks
hz_base prove layered banks hz
hz_slicer prove layered banks hz hz_group
hz_bound prove layered banks hz hz_group
hz_steps prove layered banks hz hz_group
hz_slot0 prove layered banks hz hz_group
hz_slot1 prove layered banks hz hz_group
hz_slot2 prove layered banks hz hz_group
hz_slot3 prove layered banks hz hz_group
hz_slot4 prove layered banks hz hz_group
hz_goals prove layered banks hz
cover banks
reject_cover banks

[options]
prove: mode prove
credit: depth 3
far: depth 6
order: depth 6
numbers: depth 3
reject: depth 3
hz: depth 1
horizon: mode bmc
horizon: depth 21
cover: mode cover
cover: depth 34
reject_cover: mode cover
reject_cover: depth 24
# Cover traces are written to VCD by yosys sim from the witness, because
# bitwuzla takes over a minute to read back one deep trace
reject_cover: vcd_sim on
# Each make formal task gets at least three times its longest time in a
# loaded eight-core run, since a slower machine takes up to 1.5 times as long
credit: timeout 120
far: timeout 300
order: timeout 360
numbers: timeout 1800
reject: timeout 900
horizon: timeout 400
hz: timeout 1200
cover: timeout 1200
reject_cover: timeout 900

[engines]
free: smtbmc yices
layered: smtbmc bitwuzla
horizon: smtbmc bitwuzla
cover: smtbmc yices
reject_cover: smtbmc bitwuzla

[script]
free: read_slang -D SYNTHESIS --top mel_vt_formal mel_pkg.sv mel_delay_line.sv mel_prio_enc.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_slots.sv mel_vt_broadcast.sv mel_vt_self.sv mel_vt_slicer.sv mel_vt_reject.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
far: read_slang -D SYNTHESIS --top mel_vt_formal mel_pkg.sv mel_delay_line.sv mel_prio_enc.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_slots.sv mel_vt_broadcast.sv mel_vt_self.sv mel_vt_slicer.sv mel_vt_reject.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
reject: read_slang -D SYNTHESIS --top mel_vt_formal mel_pkg.sv mel_delay_line.sv mel_prio_enc.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_slots.sv mel_vt_broadcast.sv mel_vt_self.sv mel_vt_slicer.sv mel_vt_reject.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
numbers: read_slang -D SYNTHESIS -D MEL_VT_BANK_SET -D MEL_VT_RUN_BOUND --top mel_vt_formal mel_pkg.sv mel_delay_line.sv mel_prio_enc.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_slots.sv mel_vt_broadcast.sv mel_vt_self.sv mel_vt_slicer.sv mel_vt_reject.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
banks: read_slang -D SYNTHESIS -D MEL_VT_BANK_SET --top mel_vt_formal mel_pkg.sv mel_delay_line.sv mel_prio_enc.sv mel_timebase.sv mel_vt_horizon.sv mel_vt_slots.sv mel_vt_broadcast.sv mel_vt_self.sv mel_vt_slicer.sv mel_vt_reject.sv mel_reconfig.sv mel_validation_table.sv mel_vt_props.sv mel_vt_bind.sv mel_vt_formal.sv
prep -top mel_vt_formal
prove: chformal -cover -remove
horizon: chformal -cover -remove
layered: chformal -early
credit: select -set keep mel_vt_formal/dut.u_vt_props.g_credit* mel_vt_formal/dut.u_vt_props.g_inv_credit* mel_vt_formal/dut.u_vt_props.a_inv_bcast_gap %%
order: select -set keep mel_vt_formal/dut.u_vt_props.a_bcast_in_order mel_vt_formal/dut.u_vt_props.g_window* mel_vt_formal/dut.u_vt_props.a_start_oldest mel_vt_formal/dut.u_vt_props.a_alloc_free_slot mel_vt_formal/dut.u_vt_props.a_done_frees_built mel_vt_formal/dut.u_vt_props.a_offer_after_ne mel_vt_formal/dut.u_vt_props.a_runs_frozen mel_vt_formal/dut.u_vt_props.a_slot_field_range mel_vt_formal/dut.u_vt_props.a_inv_pointers mel_vt_formal/dut.u_vt_props.a_inv_ring mel_vt_formal/dut.u_vt_props.a_inv_building mel_vt_formal/dut.u_vt_props.a_inv_bcast_gap mel_vt_formal/dut.u_vt_props.g_inv_slot* mel_vt_formal/dut.u_vt_props.g_inv_ne_pipe* mel_vt_formal/dut.u_vt_props.a_rejected_never_sent mel_vt_formal/dut.u_vt_props.a_skip_only_rejected mel_vt_formal/dut.u_vt_props.a_skip_empties_slot mel_vt_formal/dut.u_vt_props.g_reject_slot* mel_vt_formal/dut.u_vt_props.a_inv_skip mel_vt_formal/dut.u_vt_props.a_inv_apply_target mel_vt_formal/dut.u_vt_props.g_inv_rejected* %%
layered: select -set order mel_vt_formal/dut.u_vt_props.a_bcast_in_order mel_vt_formal/dut.u_vt_props.g_window* mel_vt_formal/dut.u_vt_props.a_start_oldest mel_vt_formal/dut.u_vt_props.a_alloc_free_slot mel_vt_formal/dut.u_vt_props.a_done_frees_built mel_vt_formal/dut.u_vt_props.a_offer_after_ne mel_vt_formal/dut.u_vt_props.a_runs_frozen mel_vt_formal/dut.u_vt_props.a_slot_field_range mel_vt_formal/dut.u_vt_props.a_inv_pointers mel_vt_formal/dut.u_vt_props.a_inv_ring mel_vt_formal/dut.u_vt_props.a_inv_building mel_vt_formal/dut.u_vt_props.a_inv_bcast_gap mel_vt_formal/dut.u_vt_props.g_inv_slot* mel_vt_formal/dut.u_vt_props.g_inv_ne_pipe* mel_vt_formal/dut.u_vt_props.a_rejected_never_sent mel_vt_formal/dut.u_vt_props.a_skip_only_rejected mel_vt_formal/dut.u_vt_props.a_skip_empties_slot mel_vt_formal/dut.u_vt_props.g_reject_slot* mel_vt_formal/dut.u_vt_props.a_inv_skip mel_vt_formal/dut.u_vt_props.a_inv_apply_target mel_vt_formal/dut.u_vt_props.g_inv_rejected* %%
layered: chformal -assert -assert2assume @order
reject: select -set keep mel_vt_formal/dut.u_vt_props.a_reject_outcome mel_vt_formal/dut.u_vt_props.a_start_sees_reject mel_vt_formal/dut.u_vt_props.a_tag_record_ring mel_vt_formal/dut.u_vt_props.a_inv_lookup mel_vt_formal/dut.u_vt_props.a_inv_apply mel_vt_formal/dut.u_vt_props.a_inv_rejected mel_vt_formal/dut.u_vt_props.a_inv_tag_record mel_vt_formal/dut.u_vt_props.g_inv_tag* %%
numbers: select -set keep mel_vt_formal/dut.u_vt_props.a_run_only_has_run mel_vt_formal/dut.u_vt_props.a_enter_number mel_vt_formal/dut.u_vt_props.a_event_number mel_vt_formal/dut.u_vt_props.g_run* mel_vt_formal/dut.u_vt_props.a_inv_offer mel_vt_formal/dut.u_vt_props.a_inv_numbers mel_vt_formal/a_inv_* mel_vt_formal/a_val_spacing_legal %%
horizon: select -set keep mel_vt_formal/dut.u_vt_props.*a_horizon_* %%
hz: select -set keep mel_vt_formal/dut.u_vt_props.*a_horizon_* mel_vt_formal/a_hz_* mel_vt_formal/*a_hz_* mel_vt_formal/a_inv_val_pipe mel_vt_formal/a_inv_val_pending mel_vt_formal/a_inv_self_spacing %%
far: select -set keep mel_vt_formal/dut.u_vt_props.g_far_mark* mel_vt_formal/dut.u_vt_props.g_far_window* %%
credit: cutpoint mel_vt_formal/dut.u_bcast.complete_d_q mel_vt_formal/dut.u_bcast.stage_d_q
cut: cutpoint mel_vt_formal/dut.u_bcast.complete_d_q mel_vt_formal/horizon mel_vt_formal/dut.val_start_q mel_vt_formal/dut.self_start mel_vt_formal/dut.slice_start mel_vt_formal/dut.slice_valid
prove: chformal -assert -remove mel_vt_formal/* @keep %d
hz: select -set base mel_vt_formal/*a_hz_inv_time mel_vt_formal/*a_hz_inv_stage_time mel_vt_formal/*a_hz_inv_live_lag mel_vt_formal/*a_hz_inv_reset_state mel_vt_formal/*a_hz_inv_reset_slicer mel_vt_formal/*a_hz_inv_settle mel_vt_formal/*a_hz_inv_bank mel_vt_formal/*a_hz_inv_bank_lag mel_vt_formal/*a_hz_inv_bank_age mel_vt_formal/*a_hz_inv_bank_live mel_vt_formal/*a_hz_inv_lw_range mel_vt_formal/*a_hz_inv_val_decide mel_vt_formal/*a_hz_inv_val_times mel_vt_formal/*a_hz_inv_val_start mel_vt_formal/*a_hz_inv_self_start mel_vt_formal/*a_hz_inv_self_time mel_vt_formal/*a_hz_inv_alloc mel_vt_formal/*a_hz_inv_epochs mel_vt_formal/*a_hz_inv_switch_time mel_vt_formal/*a_hz_inv_release_late mel_vt_formal/*a_hz_inv_release_idle mel_vt_formal/*a_hz_inv_drain mel_vt_formal/*a_hz_inv_last_far_late mel_vt_formal/*a_hz_inv_live_rise mel_vt_formal/*a_hz_inv_table_rise mel_vt_formal/*a_hz_inv_live_stage mel_vt_formal/*a_hz_inv_live_run mel_vt_formal/*a_hz_inv_old_run mel_vt_formal/*a_hz_inv_rise_run mel_vt_formal/*a_hz_inv_first_tick mel_vt_formal/*a_hz_inv_restart mel_vt_formal/*a_hz_inv_restart_tick mel_vt_formal/*a_hz_inv_restart_rise mel_vt_formal/*a_hz_inv_level_reset mel_vt_formal/*a_hz_inv_out_range mel_vt_formal/*a_hz_inv_out_far mel_vt_formal/*a_hz_inv_far_clear mel_vt_formal/a_inv_val_pipe mel_vt_formal/a_inv_val_pending mel_vt_formal/a_inv_self_spacing %%
hz: select -set goals mel_vt_formal/dut.u_vt_props.*a_horizon_* %%
hz_base: chformal -assert -remove mel_vt_formal/* @base %d
hz_group: chformal -assert -assert2assume @base
hz_group: chformal -assert -remove @goals
hz_slicer: select -set target mel_vt_formal/*a_hz_inv_slicer mel_vt_formal/*a_hz_inv_slice_end mel_vt_formal/*a_hz_inv_slice_steps mel_vt_formal/*a_hz_inv_slice_start mel_vt_formal/*a_hz_inv_cur_limit mel_vt_formal/*a_hz_inv_old_limit mel_vt_formal/*a_hz_inv_old_enabled mel_vt_formal/*a_hz_inv_release_done mel_vt_formal/*a_hz_inv_last_far mel_vt_formal/*a_hz_inv_slice_fresh mel_vt_formal/*a_hz_inv_slice_covered mel_vt_formal/*a_hz_inv_horizon_age %%
hz_bound: select -set target mel_vt_formal/*a_hz_inv_level_bound mel_vt_formal/*a_hz_inv_level_fixed %%
hz_steps: select -set target mel_vt_formal/*a_hz_inv_level_slice mel_vt_formal/*a_hz_inv_level_step mel_vt_formal/*a_hz_inv_leaf_step mel_vt_formal/*a_hz_inv_out_prev mel_vt_formal/*a_hz_inv_out_step %%
hz_slot0: select -set target mel_vt_formal/g_hz_tree?*?.g_level?0?.g_slot?*?.a_hz_inv_level_slot %%
hz_slot1: select -set target mel_vt_formal/g_hz_tree?*?.g_level?1?.g_slot?*?.a_hz_inv_level_slot %%
hz_slot2: select -set target mel_vt_formal/g_hz_tree?*?.g_level?2?.g_slot?*?.a_hz_inv_level_slot %%
hz_slot3: select -set target mel_vt_formal/g_hz_tree?*?.g_level?3?.g_slot?*?.a_hz_inv_level_slot %%
hz_slot4: select -set target mel_vt_formal/g_hz_tree?*?.g_level?4?.g_slot?*?.a_hz_inv_level_slot %%
hz_group: select -set later t:$check mel_vt_formal/* @target %d %i
hz_group: chformal -assert -delay 1 @later
hz_group: chformal -assert -assert2assume @later
hz_goals: chformal -assert -assert2assume mel_vt_formal/* @goals %d
horizon: chformal -assert -remove mel_vt_formal/* @keep %d
cover: chformal -cover -remove mel_vt_formal/dut.u_vt_props.c_reject_*
reject_cover: select -set reach mel_vt_formal/dut.u_vt_props.c_reject_* %%
reject_cover: chformal -cover -remove mel_vt_formal/* @reach %d

[files]
../../rtl/mel_pkg.sv
../../rtl/prim/mel_delay_line.sv
../../rtl/prim/mel_prio_enc.sv
../../rtl/mel_timebase.sv
../../rtl/mel_vt_horizon.sv
../../rtl/mel_vt_slots.sv
../../rtl/mel_vt_broadcast.sv
../../rtl/mel_vt_self.sv
../../rtl/mel_vt_slicer.sv
../../rtl/mel_vt_reject.sv
../../rtl/mel_reconfig.sv
../../rtl/mel_validation_table.sv
mel_vt_props.sv
mel_vt_bind.sv
mel_vt_formal.sv
