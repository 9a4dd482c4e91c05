// Epoch handover checks for binding into a simulation of the top level
bind mel_top mel_ho_props #(
    .HORIZON_AGE_KEPT(1'b0)
) u_ho_props (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .time_bus_i      (time_bus),
    .cmd_epoch_i     (cmd_epoch),
    .horizon_i       (horizon),
    .refused_switch_i(refused_switch),
    .cfg_i           (cfg),
    .refused_write_i (refused_write),
    .time_info_i     (time_info),
    .reg_req_i       (reg_req),
    .epoch_ctl_i     (epoch_ctl),
    .mask_req_i      (mask_req),
    .reconfig_state_i(u_reconfig.state_q),
    .toggle_at_i     (u_reconfig.toggle_at_q),
    .last_old_i      (u_reconfig.last_old_q),
    .last_corrected_i(u_reconfig.last_corrected),
    .last_far_i      (u_reconfig.last_far_q),
    .fe_span_i       (u_reconfig.fe_span_q),
    .fe_due_i        (u_reconfig.fe_due_q),
    .fe_done_i       (u_reconfig.fe_done_q),
    .release_due_i   (u_reconfig.release_due_q),
    .release_tick_i  (u_reconfig.release_tick_q),
    .mask_hot_i      (u_config.mask_hot_q),
    .mask_offset_i   (u_config.mask_offset_q)
);
