// Validation table checks bound into every simulation that elaborates the table
bind mel_validation_table mel_vt_props #(
    .NUM_SRC(NUM_SRC)
) u_vt_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .bcast_i         (bcast_o),
    .credit_i        (credit_i),
    .ne_i            (ne_i),
    .horizon_i       (horizon_o),
    .time_info_i     (time_info_i),
    .slot_i          (slot_o),
    .slot_start_i    (slot_start_i),
    .slot_done_i     (slot_done_i),
    .alloc_valid_i   (do_alloc || run_new_slot),
    .alloc_run_only_i(run_new_slot),
    .alloc_slot_i    (tail_idx),
    .alloc_claim_i   (alloc.claim),
    .alloc_start_i   (alloc.start),
    .alloc_width_i   (alloc.width),
    .used_i          (used_q)
);
