// Validation table checks for formal and for binding into simulation
module mel_vt_props
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input bcast_t                                bcast_i,
    input logic       [  NUM_SRC-1:0]            credit_i,
    input logic       [  NUM_SRC-1:0]            ne_i,
    input horizon_t                              horizon_i,
    // Only now and live are used
    /* verilator lint_off UNUSEDSIGNAL */
    input time_info_t                            time_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Header fields of the slot are the builder's business
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_info_t                            slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  slot_start_i,
    input logic                                  slot_done_i,
    // Allocation and slot occupancy inside the table
    input logic                                  alloc_valid_i,
    input logic                                  alloc_run_only_i,
    input logic       [   SLOT_W-1:0]            alloc_slot_i,
    input logic       [          1:0]            alloc_claim_i,
    input tsx_t       [          1:0]            alloc_start_i,
    input logic       [          1:0][WIN_W-1:0] alloc_width_i,
    input logic       [NUM_SLOTS-1:0]            used_i
);

  localparam int unsigned STAMP_W = SLOT_W + 1;
  localparam int unsigned OUT_W = $clog2(MATCH_Q_DEPTH + 2);

  // Slot records
  // A stamp gives the allocation order. At most NUM_SLOTS slots are held, so
  // comparing ages modulo 2 * NUM_SLOTS is exact.
  logic [   STAMP_W-1:0]                         next_stamp_q;
  logic [ NUM_SLOTS-1:0][STAMP_W-1:0]            stamp_q;
  logic [ NUM_SLOTS-1:0]                         held_q;
  logic [ NUM_SLOTS-1:0]                         to_send_q;
  logic [ NUM_SLOTS-1:0]                         ne_wait_q;
  logic [ NUM_SLOTS-1:0][        1:0]            claim_q;
  tsx_t [ NUM_SLOTS-1:0][        1:0]            start_q;
  logic [ NUM_SLOTS-1:0][        1:0][WIN_W-1:0] width_q;
  logic [ NUM_SLOTS-1:0][NUM_SRC-1:0]            ne_q;

  // Broadcasts waiting for their ne vector
  logic [NE_LATENCY-1:0]                         ne_pipe_q;
  logic [NE_LATENCY-1:0][ SLOT_W-1:0]            ne_slot_pipe_q;
  logic                                          ne_capture;
  logic [    SLOT_W-1:0]                         ne_slot;

  assign ne_capture = ne_pipe_q[NE_LATENCY-1];
  assign ne_slot    = ne_slot_pipe_q[NE_LATENCY-1];

  // Builder side
  logic              building_q;
  logic [       1:0] build_age_q;
  logic [SLOT_W-1:0] built_q;
  run_t [       2:0] runs_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_stamp_q   <= '0;
      stamp_q        <= '0;
      held_q         <= '0;
      to_send_q      <= '0;
      ne_wait_q      <= '0;
      claim_q        <= '0;
      start_q        <= '0;
      width_q        <= '0;
      ne_q           <= '0;
      ne_pipe_q      <= '0;
      ne_slot_pipe_q <= '0;
      building_q     <= 1'b0;
      build_age_q    <= '0;
      built_q        <= '0;
      runs_prev_q    <= '0;
    end else begin
      ne_pipe_q      <= {ne_pipe_q[NE_LATENCY-2:0], bcast_i.valid};
      ne_slot_pipe_q <= {ne_slot_pipe_q[NE_LATENCY-2:0], bcast_i.slot};
      runs_prev_q    <= slot_i.runs;

      if (bcast_i.valid) begin
        to_send_q[bcast_i.slot] <= 1'b0;
      end

      if (ne_capture) begin
        ne_wait_q[ne_slot] <= 1'b0;
        ne_q[ne_slot]      <= ne_i;
      end

      if (slot_start_i) begin
        building_q  <= 1'b1;
        build_age_q <= '0;
        built_q     <= slot_i.slot;
      end else if (building_q && build_age_q != '1) begin
        build_age_q <= build_age_q + 1'b1;
      end

      if (slot_done_i) begin
        building_q      <= 1'b0;
        held_q[built_q] <= 1'b0;
      end

      if (alloc_valid_i) begin
        next_stamp_q            <= next_stamp_q + 1'b1;
        stamp_q[alloc_slot_i]   <= next_stamp_q;
        held_q[alloc_slot_i]    <= 1'b1;
        to_send_q[alloc_slot_i] <= !alloc_run_only_i;
        ne_wait_q[alloc_slot_i] <= !alloc_run_only_i;
        claim_q[alloc_slot_i]   <= alloc_run_only_i ? 2'b00 : alloc_claim_i;
        start_q[alloc_slot_i]   <= alloc_start_i;
        width_q[alloc_slot_i]   <= alloc_width_i;
      end
    end
  end

  // Oldest slot still waiting for its broadcast, and oldest held slot
  logic [NUM_SLOTS-1:0] older_to_send;
  logic [NUM_SLOTS-1:0] older_held;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      older_to_send[i] = 1'b0;
      older_held[i]    = 1'b0;
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if ((STAMP_W'(next_stamp_q - stamp_q[j]) > STAMP_W'(next_stamp_q - stamp_q[i]))) begin
          older_to_send[i] = older_to_send[i] | to_send_q[j];
          older_held[i]    = older_held[i] | held_q[j];
        end
      end
    end
  end

  // Broadcasts that every source still has to drain
  logic [NUM_SRC-1:0][OUT_W-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        outstanding_q[s] <= outstanding_q[s] + OUT_W'(bcast_i.valid) - OUT_W'(credit_i[s]);
      end
    end
  end

  // Horizon of the previous cycle, and the first tick of each epoch
  // The horizon tree and the bank constants behind it start from zero, so
  // the horizon is only judged once they have settled after reset. An epoch
  // has no hit before its first tick, so window starts and horizon times are
  // judged no earlier than that tick. A validation stamped just before a
  // switch claims the new epoch with a window that starts earlier.
  localparam int unsigned HORIZON_SETTLE = 12;

  horizon_t       horizon_prev_q;
  logic     [4:0] since_reset_q;
  logic           settled;
  logic     [1:0] live_prev_q;
  tsx_t     [1:0] first_tick_q;
  tsx_t     [1:0] horizon_eff;
  tsx_t     [1:0] horizon_prev_eff;

  assign settled = (since_reset_q == 5'(HORIZON_SETTLE));

  function automatic tsx_t not_before(tsx_t t, tsx_t first);
    return tsx_before(t, first) ? first : t;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_prev_q <= '0;
      since_reset_q  <= '0;
      live_prev_q    <= 2'b01;
      first_tick_q   <= '0;
    end else begin
      horizon_prev_q <= horizon_i;
      live_prev_q    <= time_info_i.live;
      if (!settled) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
      for (int e = 0; e < 2; e++) begin
        if (time_info_i.live[e] && !live_prev_q[e]) begin
          first_tick_q[e] <= time_info_i.now;
        end
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_effective
    assign horizon_eff[e]      = not_before(horizon_i.time_x[e], first_tick_q[e]);
    assign horizon_prev_eff[e] = not_before(horizon_prev_q.time_x[e], first_tick_q[e]);
  end

  // Event numbers that the builder takes out, per kind
  logic [2:0][EVT_NUM_W-1:0] next_num_q;
  logic [2:0][EVT_NUM_W-1:0] after_event;
  logic [2:0][EVT_NUM_W-1:0] after_runs;
  logic [2:0]                run_ok;
  logic                      event_ok;

  function automatic logic same_number(logic [1:0] kind, logic [EVT_NUM_W-1:0] a,
                                       logic [EVT_NUM_W-1:0] b);
    // VALIDATE tags count modulo 64 and are zero-extended
    if (kind == KIND_VALIDATE) begin
      return (a[TAG_W-1:0] == b[TAG_W-1:0]) && (b[EVT_NUM_W-1:TAG_W] == '0);
    end
    return a == b;
  endfunction

  always_comb begin
    after_event = next_num_q;
    event_ok    = 1'b1;
    if (!slot_i.run_only) begin
      event_ok = (slot_i.kind != KIND_NONE) &&
          same_number(slot_i.kind, next_num_q[slot_i.kind], slot_i.evt_num);
      after_event[slot_i.kind] = next_num_q[slot_i.kind] + 1'b1;
    end

    after_runs = after_event;
    for (int k = 0; k < 3; k++) begin
      run_ok[k] = 1'b1;
      if (slot_i.runs[k].valid) begin
        run_ok[k] = same_number(2'(k), after_event[k], slot_i.runs[k].first) &&
            (slot_i.runs[k].count != '0);
        after_runs[k] = after_event[k] + slot_i.runs[k].count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_num_q <= '0;
    end else if (slot_done_i) begin
      next_num_q <= after_runs;
      next_num_q[KIND_VALIDATE] <= EVT_NUM_W'(after_runs[KIND_VALIDATE][TAG_W-1:0]);
    end
  end

  // Broadcast order and content
  a_bcast_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bcast_i.valid || (to_send_q[bcast_i.slot] && !older_to_send[bcast_i.slot])));

  for (genvar e = 0; e < 2; e++) begin : g_window
    a_bcast_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!bcast_i.valid || ((bcast_i.win[e].claim == claim_q[bcast_i.slot][e]) &&
       (!bcast_i.win[e].claim || ((bcast_i.win[e].start == start_q[bcast_i.slot][e]) &&
                                  (bcast_i.win[e].width == width_q[bcast_i.slot][e]))))));
  end

  // Match-queue credit on every source
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_credit
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding_q[s] <= OUT_W'(MATCH_Q_DEPTH)));
  end

  // Horizon against windows still in flight
  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot
    for (genvar e = 0; e < 2; e++) begin : g_epoch
      a_horizon_covers :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!(settled && ne_wait_q[i] && claim_q[i][e] && horizon_i.valid[e]) ||
         !tsx_before(
          not_before(start_q[i][e], first_tick_q[e]), horizon_eff[e]
      )));
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_monotone
    a_horizon_monotone :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(settled && horizon_i.valid[e] && horizon_prev_q.valid[e]) ||
       !tsx_before(
        horizon_eff[e], horizon_prev_eff[e]
    )));
  end

  // Slots toward the builder
  a_offer_after_ne :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!slot_i.valid || (held_q[slot_i.slot] &&
     (slot_i.run_only || (!ne_wait_q[slot_i.slot] &&
                          (slot_i.nonempty[NUM_SRC-1:0] == ne_q[slot_i.slot]))))));

  a_start_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!slot_start_i || (held_q[slot_i.slot] && !older_held[slot_i.slot])));

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (!alloc_valid_i || !held_q[alloc_slot_i]));

  a_done_frees_built :
  assert property (@(posedge clk) disable iff (!rst_n) (used_i == held_q));

  a_runs_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(building_q && build_age_q != '0) || (slot_i.runs == runs_prev_q)));

  // Numbers leave once each and in order
  a_event_number :
  assert property (@(posedge clk) disable iff (!rst_n) (!slot_done_i || event_ok));

  a_run_only_has_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(slot_done_i && slot_i.run_only) ||
     (slot_i.runs[0].valid || slot_i.runs[1].valid || slot_i.runs[2].valid)));

  for (genvar k = 0; k < 3; k++) begin : g_run
    a_run_number :
    assert property (@(posedge clk) disable iff (!rst_n) (!slot_done_i || run_ok[k]));
  end

  // Reach of the bounded proof
  c_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) (&used_i));

  c_full_run_built :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_done_i && slot_i.runs[KIND_VALIDATE].valid &&
     slot_i.runs[KIND_VALIDATE].flags[RUN_FULL]));

  c_lost_run_built :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_done_i && slot_i.runs[KIND_VALIDATE].valid &&
     slot_i.runs[KIND_VALIDATE].flags[RUN_LOST]));

  c_validate_built :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_done_i && !slot_i.run_only && (slot_i.kind == KIND_VALIDATE)));

  c_two_epoch_bcast :
  cover property (@(posedge clk) disable iff (!rst_n)
    (bcast_i.valid && bcast_i.win[0].claim && bcast_i.win[1].claim));

  c_credit_stall :
  cover property (@(posedge clk) disable iff (!rst_n) (outstanding_q[0] == OUT_W'(MATCH_Q_DEPTH)));

endmodule
