rtl/mel_pkg.sv
rtl/prim/mel_sync.sv
rtl/prim/mel_reset_sync.sv
rtl/prim/mel_fifo.sv
rtl/prim/mel_prio_enc.sv
rtl/prim/mel_tmr_reg.sv
rtl/prim/mel_sat_counter.sv
rtl/prim/mel_delay_line.sv
rtl/mel_cmd_decoder.sv
rtl/mel_timebase.sv
rtl/mel_reconfig.sv
rtl/mel_hot_timer.sv
rtl/mel_config.sv
rtl/mel_monitor.sv
rtl/mel_match_buffer.sv
rtl/mel_bus_banks.sv
rtl/mel_source_check.sv
rtl/mel_source_readout.sv
rtl/mel_release_squash.sv
rtl/mel_hot_pixels.sv
rtl/mel_dc_buffer.sv
rtl/mel_cluster_table.sv
rtl/mel_strip_group.sv
rtl/mel_vt_slicer.sv
rtl/mel_vt_self.sv
rtl/mel_vt_horizon.sv
rtl/mel_vt_slots.sv
rtl/mel_vt_broadcast.sv
rtl/mel_vt_reject.sv
rtl/mel_validation_table.sv
rtl/mel_event_builder.sv
rtl/mel_framer_lane.sv
rtl/mel_output_framer.sv
rtl/mel_top.sv
