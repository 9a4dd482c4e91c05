// Validation table checks for formal and for binding into simulation
module mel_vt_props
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC       = 2,
    // Follow the table, which the formal harness shrinks
    // verilator lint_off VARHIDDEN
    parameter int unsigned NUM_SLOTS     = mel_pkg::NUM_SLOTS,
    parameter int unsigned SLOT_W        = $clog2(NUM_SLOTS),
    parameter int unsigned MATCH_Q_DEPTH = mel_pkg::MATCH_Q_DEPTH,
    // verilator lint_on VARHIDDEN
    parameter int unsigned CREDIT_W      = $clog2(MATCH_Q_DEPTH + 1),
    parameter int unsigned NUM_TAGS      = 2 ** TAG_W,
    parameter int unsigned INFO_W        = 4 + EVT_NUM_W + TS_W + 2 * (1 + TSX_W + WIN_W)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input bcast_t                                    bcast_i,
    input logic       [   NUM_SRC-1:0]               credit_i,
    input logic       [   NUM_SRC-1:0]               ne_i,
    input horizon_t                                  horizon_i,
    input logic       [           1:0]               fine_en_i,
    // Only now and live are used
    /* verilator lint_off UNUSEDSIGNAL */
    input time_info_t                                time_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Header fields of the slot are the builder's business
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_info_t                                slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      slot_start_i,
    input logic                                      slot_done_i,
    // Allocation and slot occupancy inside the table
    input logic                                      alloc_valid_i,
    input logic                                      alloc_run_only_i,
    input logic       [    SLOT_W-1:0]               alloc_slot_i,
    input kind_e                                     alloc_kind_i,
    input logic       [ EVT_NUM_W-1:0]               alloc_num_i,
    input logic       [           1:0]               alloc_claim_i,
    // Claims that a slot still holds, and the release of an index
    input logic       [ NUM_SLOTS-1:0][         1:0] claim_i,
    input logic       [           1:0]               released_i,
    input tsx_t       [           1:0]               alloc_start_i,
    input logic       [           1:0][   WIN_W-1:0] alloc_width_i,
    // Refused numbers joining a run
    input logic                                      run_valid_i,
    input kind_e                                     run_kind_i,
    input logic       [ EVT_NUM_W-1:0]               run_first_i,
    input logic       [ RUN_CNT_W-1:0]               run_count_i,
    input logic       [RUN_FLAG_W-1:0]               run_flags_i,
    input logic       [ NUM_SLOTS-1:0]               used_i,
    // Table state behind the helper invariants
    input logic       [      SLOT_W:0]               head_i,
    input logic       [      SLOT_W:0]               tail_i,
    input logic       [      SLOT_W:0]               bcast_ptr_i,
    input logic       [ NUM_SLOTS-1:0]               run_only_i,
    input logic       [ NUM_SLOTS-1:0]               started_i,
    input logic       [ NUM_SLOTS-1:0]               ne_back_i,
    input logic       [ NUM_SLOTS-1:0][ NUM_SRC-1:0] nonempty_i,
    // Slot records of the table, which end with claim, start and width
    input logic       [ NUM_SLOTS-1:0][  INFO_W-1:0] info_i,
    input run_t       [ NUM_SLOTS-1:0][         2:0] runs_i,
    input logic                                      val_pend_i,
    input logic                                      val_lost_pend_i,
    input logic       [     TAG_W-1:0]               val_tag_i,
    input logic       [     TAG_W-1:0]               val_lost_i,
    // Only the valid bit, tag and lost count of the request are used
    /* verilator lint_off UNUSEDSIGNAL */
    input val_req_t                                  val_in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ EVT_NUM_W-1:0]               self_count_i,
    input logic       [ EVT_NUM_W-1:0]               slice_count_i,
    input logic       [   NUM_SRC-1:0][CREDIT_W-1:0] credit_count_i,
    input logic       [           1:0]               bcast_gap_i,
    input logic                                      credit_ok_i,
    // Next slice start of each index, a horizon candidate
    input logic       [           1:0]               slice_next_valid_i,
    input tsx_t       [           1:0]               slice_next_start_i,
    // Second-level reject: the port, the lookup register, the result as the
    // ring applies it, the ring's rejected bits, skips and the tag records
    input cmd_rej_t                                  rej_i,
    input cmd_rej_t                                  lookup_i,
    input logic                                      apply_valid_i,
    input logic                                      apply_unmatched_i,
    input logic                                      apply_placed_i,
    input logic       [    SLOT_W-1:0]               apply_slot_i,
    input logic       [ NUM_SLOTS-1:0]               rejected_i,
    input logic                                      skip_valid_i,
    input logic       [    SLOT_W-1:0]               skip_slot_i,
    input logic       [ NUM_SLOTS-1:0][         1:0] hz_valid_i,
    input logic       [  NUM_TAGS-1:0][         1:0] record_i,
    // Far window starts of the slots, and the placement of a validation
    input logic       [ NUM_SLOTS-1:0][         1:0] slot_far_i,
    input logic                                      place_valid_i,
    // Only the outcome pulses are used
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_evt_t                                  glb_evt_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned STAMP_W = SLOT_W + 1;
  localparam int unsigned BCAST_GAP = 4;
  localparam int unsigned OUT_W = $clog2(MATCH_Q_DEPTH + 2);

  // Slot records
  // A stamp gives the allocation order. At most NUM_SLOTS slots are held, so
  // comparing ages modulo 2 * NUM_SLOTS is exact.
  logic [  STAMP_W-1:0]                         next_stamp_q;
  logic [NUM_SLOTS-1:0][STAMP_W-1:0]            stamp_q;
  logic [NUM_SLOTS-1:0]                         held_q;
  logic [NUM_SLOTS-1:0]                         to_send_q;
  logic [NUM_SLOTS-1:0]                         ne_wait_q;
  logic [NUM_SLOTS-1:0][        1:0]            claim_q;
  logic [NUM_SLOTS-1:0][        1:0]            claim_prev_q;
  tsx_t [NUM_SLOTS-1:0][        1:0]            start_q;
  logic [NUM_SLOTS-1:0][        1:0][WIN_W-1:0] width_q;
  logic [NUM_SLOTS-1:0][NUM_SRC-1:0]            ne_q;

  // Slot fields of the shared records are as wide as the full table
  logic [   SLOT_W-1:0]                         bcast_slot;
  logic [   SLOT_W-1:0]                         offer_slot;

  assign bcast_slot = SLOT_W'(bcast_i.slot);
  assign offer_slot = SLOT_W'(slot_i.slot);

  // Broadcasts waiting for their ne vector
  logic [NE_LATENCY-1:0]             ne_pipe_q;
  logic [NE_LATENCY-1:0][SLOT_W-1:0] ne_slot_pipe_q;
  logic                              ne_capture;
  logic [    SLOT_W-1:0]             ne_slot;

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
      claim_prev_q   <= '0;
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
      ne_slot_pipe_q <= {ne_slot_pipe_q[NE_LATENCY-2:0], bcast_slot};
      runs_prev_q    <= slot_i.runs;

      if (bcast_i.valid) begin
        to_send_q[bcast_slot] <= 1'b0;
      end

      // A skip stands for the broadcast and its empty ne vector
      if (skip_valid_i) begin
        to_send_q[skip_slot_i] <= 1'b0;
        ne_wait_q[skip_slot_i] <= 1'b0;
        ne_q[skip_slot_i]      <= '0;
      end

      if (ne_capture) begin
        ne_wait_q[ne_slot] <= 1'b0;
        ne_q[ne_slot]      <= ne_i;
      end

      if (slot_start_i) begin
        building_q  <= 1'b1;
        build_age_q <= '0;
        built_q     <= offer_slot;
      end else if (building_q && build_age_q != '1) begin
        build_age_q <= build_age_q + 1'b1;
      end

      if (slot_done_i) begin
        building_q      <= 1'b0;
        held_q[built_q] <= 1'b0;
      end

      // A release drops the claims of its index
      for (int i = 0; i < NUM_SLOTS; i++) begin
        claim_q[i] <= claim_q[i] & ~released_i;
      end
      claim_prev_q <= claim_q;

      if (alloc_valid_i) begin
        next_stamp_q            <= next_stamp_q + 1'b1;
        stamp_q[alloc_slot_i]   <= next_stamp_q;
        held_q[alloc_slot_i]    <= 1'b1;
        to_send_q[alloc_slot_i] <= !alloc_run_only_i;
        ne_wait_q[alloc_slot_i] <= !alloc_run_only_i;
        claim_q[alloc_slot_i]   <= alloc_run_only_i ? 2'b00 : (alloc_claim_i & ~released_i);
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
  // judged no earlier than that tick. With FINE_EN set the first tick lies
  // OFF_MARGIN ticks before the switch, since corrected times reach back that
  // far. A validation stamped just before a
  // switch claims the new epoch with a window that starts earlier. The first
  // tick is only used while the epoch is younger than 2^16 ticks, because an
  // older stored time would read as lying in the future.
  localparam int unsigned HORIZON_SETTLE = 12;

  horizon_t       horizon_prev_q;
  logic     [4:0] since_reset_q;
  logic           settled;
  logic     [1:0] live_prev_q;
  tsx_t     [1:0] first_tick_q;
  logic     [1:0] young_q;
  tsx_t     [1:0] horizon_eff;
  tsx_t     [1:0] horizon_prev_eff;

  assign settled = (since_reset_q == 5'(HORIZON_SETTLE));

  function automatic tsx_t not_before(tsx_t t, tsx_t first, logic young);
    return (young && tsx_before(t, first)) ? first : t;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_prev_q <= '0;
      since_reset_q  <= '0;
      live_prev_q    <= 2'b01;
      first_tick_q   <= '0;
      young_q        <= 2'b01;
    end else begin
      horizon_prev_q <= horizon_i;
      live_prev_q    <= time_info_i.live;
      if (!settled) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
      for (int e = 0; e < 2; e++) begin
        if (time_info_i.live[e] && !live_prev_q[e]) begin
          first_tick_q[e] <= time_info_i.now - (fine_en_i[e] ? tsx_t'(OFF_MARGIN) : tsx_t'(0));
          young_q[e]      <= 1'b1;
        end else if (tsx_t'(time_info_i.now - first_tick_q[e]) >= tsx_t'(2 ** 16)) begin
          young_q[e] <= 1'b0;
        end
      end
    end
  end

  // Horizon candidates inside the age rule
  // The horizon compares every pending window start and next slice start
  // with the current tick, so it can only be right while each of them lies
  // less than 2^15 ticks behind it (or less than 2^14 ahead, for a delayed
  // self-validation). The table keeps to that only while the builder and the
  // sources keep draining it, so the checks hold until a candidate first
  // breaks the rule, and that flag stays down for the rest of the run.
  localparam int unsigned AGE_LIMIT = 2 ** 15;
  localparam int unsigned LEAD_LIMIT = 2 ** 14;

  logic [NUM_SLOTS-1:0][1:0] slot_in_range;
  logic [          1:0]      slice_in_range;
  logic                      candidates_in_range;
  logic                      in_range_q;
  logic                      horizon_judged;

  function automatic logic within_age(tsx_t now, tsx_t t);
    return (tsx_t'(now - t) < tsx_t'(AGE_LIMIT)) || (tsx_t'(t - now) <= tsx_t'(LEAD_LIMIT));
  endfunction

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        slot_in_range[i][e] = !(ne_wait_q[i] && claim_q[i][e]) ||
            within_age(time_info_i.now, start_q[i][e]);
      end
      slice_in_range[e] = !slice_next_valid_i[e] ||
          within_age(time_info_i.now, slice_next_start_i[e]);
    end
  end

  assign candidates_in_range = (&slot_in_range) && (&slice_in_range);
  assign horizon_judged = settled && in_range_q && candidates_in_range;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_range_q <= 1'b1;
    end else if (!candidates_in_range) begin
      in_range_q <= 1'b0;
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_effective
    assign horizon_eff[e]      = not_before(horizon_i.time_x[e], first_tick_q[e], young_q[e]);
    assign horizon_prev_eff[e] = not_before(horizon_prev_q.time_x[e], first_tick_q[e], young_q[e]);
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
    // Only a VALIDATE event can be rejected, and it leaves with its own tag
    event_ok    = !slot_i.rejected || (!slot_i.run_only && (slot_i.kind == KIND_VALIDATE));
    if (!slot_i.run_only) begin
      event_ok = event_ok && (slot_i.kind != KIND_NONE) &&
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

  // Event numbers that enter the table, per kind
  logic                      alloc_event;
  logic [2:0][EVT_NUM_W-1:0] entered_q;
  logic                      enter_ok;

  assign alloc_event = alloc_valid_i && !alloc_run_only_i;

  always_comb begin
    enter_ok = 1'b1;
    if (alloc_event) begin
      enter_ok = (alloc_kind_i != KIND_NONE) &&
          same_number(alloc_kind_i, entered_q[alloc_kind_i], alloc_num_i);
    end
    if (run_valid_i) begin
      enter_ok = (run_kind_i != KIND_NONE) && (run_count_i != '0) &&
          same_number(run_kind_i, entered_q[run_kind_i], run_first_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= '0;
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (alloc_event && (alloc_kind_i == kind_e'(k))) begin
          entered_q[k] <= entered_q[k] + 1'b1;
        end
        if (run_valid_i && (run_kind_i == kind_e'(k))) begin
          entered_q[k] <= entered_q[k] + run_count_i;
        end
      end
      entered_q[KIND_VALIDATE][EVT_NUM_W-1:TAG_W] <= '0;
    end
  end

  // Broadcast order and content
  // A skip takes the place of a broadcast in the slot order
  a_bcast_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((!bcast_i.valid || (to_send_q[bcast_slot] && !older_to_send[bcast_slot])) &&
     (!skip_valid_i || (to_send_q[skip_slot_i] && !older_to_send[skip_slot_i]))));

  a_slot_field_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((32'(bcast_i.slot) < NUM_SLOTS) && (32'(slot_i.slot) < NUM_SLOTS)));

  for (genvar e = 0; e < 2; e++) begin : g_window
    a_bcast_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!bcast_i.valid || ((bcast_i.win[e].claim == claim_prev_q[bcast_slot][e]) &&
       (!bcast_i.win[e].claim || ((bcast_i.win[e].start == start_q[bcast_slot][e]) &&
                                  (bcast_i.win[e].width == width_q[bcast_slot][e]))))));
  end

  // Far marks
  // A mark goes out once per slot use and index, in the cycle the table
  // marks that window start far, and a far window is broadcast only in a
  // later cycle, so every source has taken the mark before the compare.
  logic [NUM_SLOTS-1:0][1:0] far_marked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_marked_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        for (int e = 0; e < 2; e++) begin
          if (place_valid_i && (alloc_slot_i == SLOT_W'(i))) begin
            far_marked_q[i][e] <= 1'b0;
          end else if (bcast_i.far_mark[i][e]) begin
            far_marked_q[i][e] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_far_mark
    for (genvar e = 0; e < 2; e++) begin : g_epoch
      a_far_mark_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!(bcast_i.far_mark[i][e] && far_marked_q[i][e])));

      a_far_mark_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
        (bcast_i.far_mark[i][e] == (slot_far_i[i][e] && !far_marked_q[i][e])));

      a_inv_far_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!far_marked_q[i][e] || slot_far_i[i][e]));
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_far_window
    a_inv_far_bcast :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(bcast_i.valid && bcast_i.win[e].claim && bcast_i.win[e].far_past) ||
       slot_far_i[bcast_slot][e]));

    a_far_bcast_marked :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(bcast_i.valid && bcast_i.win[e].claim && bcast_i.win[e].far_past) ||
       far_marked_q[bcast_slot][e]));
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
        (!(horizon_judged && ne_wait_q[i] && claim_q[i][e] && horizon_i.valid[e]) ||
         !tsx_before(
          not_before(start_q[i][e], first_tick_q[e], young_q[e]), horizon_eff[e]
      )));
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_monotone
    // Inside the age rule no window start is far, so neither is the horizon
    a_horizon_not_far :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(horizon_judged && horizon_i.valid[e]) || !horizon_i.far_past[e]));

    a_horizon_monotone :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(horizon_judged && horizon_i.valid[e] && horizon_prev_q.valid[e] &&
         !horizon_prev_q.far_past[e]) ||
       !tsx_before(
        horizon_eff[e], horizon_prev_eff[e]
    )));
  end

  // Slots toward the builder
  a_offer_after_ne :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!slot_i.valid || (held_q[offer_slot] &&
     (slot_i.run_only || (!ne_wait_q[offer_slot] &&
                          (slot_i.nonempty[NUM_SRC-1:0] == ne_q[offer_slot]))))));

  a_start_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!slot_start_i || (held_q[offer_slot] && !older_held[offer_slot])));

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

  a_enter_number :
  assert property (@(posedge clk) disable iff (!rst_n) enter_ok);

  a_run_only_has_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(slot_done_i && slot_i.run_only) ||
     (slot_i.runs[0].valid || slot_i.runs[1].valid || slot_i.runs[2].valid)));

  for (genvar k = 0; k < 3; k++) begin : g_run
    a_run_number :
    assert property (@(posedge clk) disable iff (!rst_n) (!slot_done_i || run_ok[k]));
  end

  // Second-level reject
  // We keep our own record of every tag. A slot holds the latest VALIDATE of
  // its tag until a younger VALIDATE of that tag enters, placed, refused or
  // lost. The tag then reads placed while its latest VALIDATE waits unstarted
  // in a slot, started from the start of that slot on, and none when the
  // latest VALIDATE was refused or lost or never came.
  localparam logic [1:0] TAG_NONE = 2'd0;
  localparam logic [1:0] TAG_PLACED = 2'd1;
  localparam logic [1:0] TAG_STARTED = 2'd2;

  logic     [NUM_SLOTS-1:0][ TAG_W-1:0] tag_q;
  logic     [NUM_SLOTS-1:0]             validate_q;
  logic     [NUM_SLOTS-1:0]             latest_q;
  logic     [ NUM_TAGS-1:0]             placed_q;
  logic     [NUM_SLOTS-1:0]             started;
  logic     [NUM_SLOTS-1:0]             latest_held;
  logic     [ NUM_TAGS-1:0][       1:0] tag_state;
  logic     [ NUM_TAGS-1:0][       1:0] tag_state_prev_q;
  logic     [ NUM_TAGS-1:0][SLOT_W-1:0] latest_slot;
  logic                                 alloc_validate;
  logic                                 validate_run;
  logic     [TAG_W-1:0]                 alloc_tag;

  assign alloc_validate = alloc_event && (alloc_kind_i == KIND_VALIDATE);
  assign validate_run   = run_valid_i && (run_kind_i == KIND_VALIDATE);
  assign alloc_tag      = alloc_num_i[TAG_W-1:0];

  // Tags a refused or lost VALIDATE run covers
  function automatic logic in_run(logic [TAG_W-1:0] tag);
    return RUN_CNT_W'(TAG_W'(tag - run_first_i[TAG_W-1:0])) < run_count_i;
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      started[i]     = building_q && (built_q == SLOT_W'(i));
      latest_held[i] = held_q[i] && validate_q[i] && latest_q[i];
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_state[t]   = placed_q[t] ? TAG_STARTED : TAG_NONE;
      latest_slot[t] = '0;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (latest_held[i] && (tag_q[i] == TAG_W'(t))) begin
          latest_slot[t] = SLOT_W'(i);
          if (!started[i]) begin
            tag_state[t] = TAG_PLACED;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q            <= '0;
      validate_q       <= '0;
      latest_q         <= '0;
      placed_q         <= '0;
      tag_state_prev_q <= '0;
    end else begin
      tag_state_prev_q <= tag_state;
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if ((alloc_validate && (tag_q[i] == alloc_tag)) || (validate_run && in_run(tag_q[i]))) begin
          latest_q[i] <= 1'b0;
        end
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (validate_run && in_run(TAG_W'(t))) begin
          placed_q[t] <= 1'b0;
        end
      end
      if (alloc_validate) begin
        placed_q[alloc_tag] <= 1'b1;
      end
      if (alloc_valid_i) begin
        tag_q[alloc_slot_i]      <= alloc_tag;
        validate_q[alloc_slot_i] <= alloc_validate;
        latest_q[alloc_slot_i]   <= alloc_validate;
      end
    end
  end

  // Outcome of each REJECT
  // The tag is looked up one cycle after the port and the result applied in
  // the next. A slot that the builder has started by then, or starts in the
  // cycle of the apply, makes the REJECT late.
  cmd_rej_t                    lookup_q;
  logic                        expect_valid_q;
  logic     [           1:0]   expect_state_q;
  logic     [    SLOT_W-1:0]   expect_slot_q;
  logic                        expect_taken;
  logic     [           2:0]   outcome_q;
  logic     [ NUM_SLOTS-1:0]   rejected_q;
  logic     [ NUM_SLOTS-1:0]   rejected_prev_q;
  logic                        skip_prev_q;
  logic     [    SLOT_W-1:0]   skip_slot_prev_q;

  assign expect_taken = expect_valid_q && (expect_state_q == TAG_PLACED) &&
      !started[expect_slot_q] && !(slot_start_i && (offer_slot == expect_slot_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q         <= '0;
      expect_valid_q   <= 1'b0;
      expect_state_q   <= TAG_NONE;
      expect_slot_q    <= '0;
      outcome_q        <= '0;
      rejected_q       <= '0;
      rejected_prev_q  <= '0;
      skip_prev_q      <= 1'b0;
      skip_slot_prev_q <= '0;
    end else begin
      lookup_q         <= rej_i;
      expect_valid_q   <= lookup_q.valid;
      expect_state_q   <= tag_state[lookup_q.tag];
      expect_slot_q    <= latest_slot[lookup_q.tag];
      outcome_q        <= {
        expect_taken,
        expect_valid_q && (expect_state_q != TAG_NONE) && !expect_taken,
        expect_valid_q && (expect_state_q == TAG_NONE)
      };
      rejected_prev_q  <= rejected_i;
      skip_prev_q      <= skip_valid_i;
      skip_slot_prev_q <= skip_slot_i;
      if (expect_taken) begin
        rejected_q[expect_slot_q] <= 1'b1;
      end
      if (alloc_valid_i) begin
        rejected_q[alloc_slot_i] <= 1'b0;
      end
    end
  end

  // The ring's view of each tag in the previous cycle, which the records
  // trail by one cycle: whether its youngest holder waits unstarted, and
  // whether any holder does
  logic [NUM_SLOTS-1:0]            ring_holder;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] ring_tag;
  logic [ NUM_TAGS-1:0]            youngest_waits;
  logic [ NUM_TAGS-1:0]            any_waits;
  logic [ NUM_TAGS-1:0]            youngest_waits_q;
  logic [ NUM_TAGS-1:0]            any_waits_q;
  logic [ NUM_TAGS-1:0]            record_agrees;

  always_comb begin
    logic [SLOT_W-1:0] index;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      ring_holder[i] = used_i[i] && !run_only_i[i] && (info_i[i][INFO_W-1-:2] == KIND_VALIDATE);
      ring_tag[i]    = info_i[i][INFO_W-4-EVT_NUM_W+TAG_W-:TAG_W];
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      youngest_waits[t] = 1'b0;
      any_waits[t]      = 1'b0;
      for (int p = 0; p < NUM_SLOTS; p++) begin
        index = head_i[SLOT_W-1:0] + SLOT_W'(p);
        if ((STAMP_W'(p) < STAMP_W'(tail_i - head_i)) && ring_holder[index] &&
            (ring_tag[index] == TAG_W'(t))) begin
          youngest_waits[t] = !started_i[index];
          any_waits[t]      = any_waits[t] || !started_i[index];
        end
      end
      record_agrees[t] = (record_i[t] != 2'd3) &&
          ((record_i[t] != TAG_PLACED) || youngest_waits_q[t]) &&
          ((record_i[t] != TAG_STARTED) || !any_waits_q[t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      youngest_waits_q <= '0;
      any_waits_q      <= '0;
    end else begin
      youngest_waits_q <= youngest_waits;
      any_waits_q      <= any_waits;
    end
  end

  // Every REJECT has exactly the outcome that the record gives
  a_reject_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({glb_evt_i.reject_taken, glb_evt_i.reject_late, glb_evt_i.reject_unmatched} == outcome_q));

  // A start sees every reject applied before it, the take of the cycle
  // before included
  a_start_sees_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!slot_start_i || (slot_i.rejected == rejected_q[offer_slot])));

  a_tag_record_ring :
  assert property (@(posedge clk) disable iff (!rst_n) (&record_agrees));

  a_rejected_never_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bcast_i.valid || !rejected_prev_q[bcast_slot]));

  a_skip_only_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!skip_valid_i || rejected_prev_q[skip_slot_i]));

  a_skip_empties_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!skip_prev_q || (ne_back_i[skip_slot_prev_q] && (nonempty_i[skip_slot_prev_q] == '0) &&
                      (hz_valid_i[skip_slot_prev_q] == '0))));

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_reject_slot
    a_started_never_rejected :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(rejected_i[i] && !rejected_prev_q[i]) || !started_i[i]));
  end

  // Helper invariants for induction
  // A slot's position is its offset from the head, and the props stamp of a
  // held slot is exactly the table pointer that allocated it.
  logic [  STAMP_W-1:0]              count;
  logic [NUM_SLOTS-1:0][STAMP_W-1:0] position;
  logic [NUM_SLOTS-1:0]              ring_used;
  logic [NUM_SLOTS-1:0]              ring_to_send;

  assign count = tail_i - head_i;

  // Window fields of each slot record
  localparam int unsigned WIDTHS_W = 2 * WIN_W;
  localparam int unsigned STARTS_W = 2 * TSX_W;

  tsx_t [NUM_SLOTS-1:0][1:0]            info_start;
  logic [NUM_SLOTS-1:0][1:0][WIN_W-1:0] info_width;

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_info
    assign info_width[i] = info_i[i][WIDTHS_W-1:0];
    assign info_start[i] = info_i[i][WIDTHS_W+:STARTS_W];
  end

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      position[i] = {1'b0, SLOT_W'(SLOT_W'(i) - head_i[SLOT_W-1:0])};
      ring_used[i] = (position[i] < count);
      ring_to_send[i] = ring_used[i] && !run_only_i[i] &&
          ((position[i] >= STAMP_W'(bcast_ptr_i - head_i)) ||
           (bcast_i.valid && (bcast_slot == SLOT_W'(i))) ||
           (skip_valid_i && (skip_slot_i == SLOT_W'(i))));
    end
  end

  a_inv_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((count <= STAMP_W'(NUM_SLOTS)) && (STAMP_W'(bcast_ptr_i - head_i) <= count) &&
     (next_stamp_q == tail_i)));

  a_inv_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ((held_q == ring_used) &&
     (to_send_q == ring_to_send)));

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_inv_slot
    a_inv_stamp :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!held_q[i] || (stamp_q[i] == STAMP_W'(head_i + position[i]))));

    a_inv_ne :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!held_q[i] || run_only_i[i] ||
       ((ne_wait_q[i] == !ne_back_i[i]) && (ne_wait_q[i] || (ne_q[i] == nonempty_i[i])))));

    a_inv_info :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!held_q[i] || run_only_i[i] ||
       ((claim_i[i] == claim_q[i]) && (info_start[i] == start_q[i]) &&
        (info_width[i] == width_q[i]))));

    a_inv_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!held_q[i] || (run_only_i[i] ?
       (runs_i[i][0].valid || runs_i[i][1].valid || runs_i[i][2].valid) :
       (info_i[i][INFO_W-1-:2] != KIND_NONE))));

    a_inv_started :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!held_q[i] || (started_i[i] == (building_q && (built_q == SLOT_W'(i))))));

    a_inv_to_send :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((!to_send_q[i] || ne_wait_q[i]) && (!(held_q[i] && run_only_i[i]) || !ne_wait_q[i]) &&
       (!ne_wait_q[i] || held_q[i])));
  end

  for (genvar d = 0; d < NE_LATENCY; d++) begin : g_inv_ne_pipe
    a_inv_ne_pipe :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!ne_pipe_q[d] || (held_q[ne_slot_pipe_q[d]] && ne_wait_q[ne_slot_pipe_q[d]] &&
                         !to_send_q[ne_slot_pipe_q[d]])));
  end

  a_inv_building :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!building_q || (held_q[built_q] && (built_q == head_i[SLOT_W-1:0]) && !ne_wait_q[built_q])));

  a_inv_bcast_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bcast_i.valid || (bcast_gap_i == 2'(BCAST_GAP - 1))));

  // A skip leaves the slot just behind the broadcast pointer, never in the
  // cycle of a broadcast
  a_inv_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!skip_valid_i || (!bcast_i.valid && (skip_slot_i == SLOT_W'(bcast_ptr_i - 1'b1)) &&
                       (STAMP_W'(bcast_ptr_i - head_i) != '0))));

  // A reject only lands on a VALIDATE slot, or on one already started
  a_inv_apply_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(apply_valid_i && apply_placed_i) || ring_holder[apply_slot_i] ||
     started_i[apply_slot_i]));

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_inv_rejected
    a_inv_rejected_holder :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(rejected_i[i] && used_i[i]) || ring_holder[i]));
  end

  // Reject model against the table
  a_inv_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) (lookup_i == lookup_q));

  // The table's record may still read placed for a slot started in the
  // cycle before the lookup, which the started bit then turns into late
  a_inv_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((apply_valid_i == expect_valid_q) &&
     (!expect_valid_q || ((apply_unmatched_i == (expect_state_q == TAG_NONE)) &&
                          ((expect_state_q != TAG_PLACED) ||
                           (apply_placed_i && (apply_slot_i == expect_slot_q))) &&
                          ((expect_state_q != TAG_STARTED) || !apply_placed_i ||
                           started_i[apply_slot_i])))));

  a_inv_rejected :
  assert property (@(posedge clk) disable iff (!rst_n) (rejected_i == rejected_q));

  a_inv_tag_record :
  assert property (@(posedge clk) disable iff (!rst_n) (record_i == tag_state_prev_q));

  // Our tags follow the slot records, and the slot with the latest VALIDATE
  // of a tag is the youngest that holds the tag
  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_inv_tag
    logic younger_twin;

    always_comb begin
      younger_twin = 1'b0;
      for (int j = 0; j < NUM_SLOTS; j++) begin
        if (held_q[j] && validate_q[j] && (tag_q[j] == tag_q[i]) &&
            (STAMP_W'(next_stamp_q - stamp_q[j]) < STAMP_W'(next_stamp_q - stamp_q[i]))) begin
          younger_twin = 1'b1;
        end
      end
    end

    a_inv_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!held_q[i] || ((validate_q[i] == ring_holder[i]) &&
                      (!validate_q[i] || (tag_q[i] == ring_tag[i])))));

    a_inv_latest :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!latest_held[i] || (placed_q[tag_q[i]] && !younger_twin)));

    a_inv_rejected_latest :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(rejected_q[i] && held_q[i]) || validate_q[i]));
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_inv_credit
    a_inv_credit_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((32'(credit_count_i[s]) + 32'(outstanding_q[s]) + 32'(bcast_i.valid)) == MATCH_Q_DEPTH));

    a_inv_credit_fresh :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!((bcast_gap_i == '0) && credit_ok_i) || (credit_count_i[s] != '0)));
  end

  // Numbers held in the table
  // Walking the held slots from the head, every event and run of a kind
  // continues the numbers of that kind where the builder stands, and the
  // walk ends at the next number to enter. A pending VALIDATE and one in the
  // request register continue the VALIDATE numbers after that.
  logic [      2:0][EVT_NUM_W-1:0] walk_end;
  logic [      2:0]                walk_ok;
  logic [TAG_W-1:0]                tag_after_table;
  logic                            pending_ok;

  function automatic logic same_count(logic [1:0] kind, logic [EVT_NUM_W-1:0] a,
                                      logic [EVT_NUM_W-1:0] b);
    if (kind == KIND_VALIDATE) begin
      return a[TAG_W-1:0] == b[TAG_W-1:0];
    end
    return a == b;
  endfunction

  always_comb begin
    logic [SLOT_W-1:0] index;
    for (int k = 0; k < 3; k++) begin
      walk_end[k] = next_num_q[k];
      walk_ok[k]  = 1'b1;
      for (int p = 0; p < NUM_SLOTS; p++) begin
        index = head_i[SLOT_W-1:0] + SLOT_W'(p);
        if (STAMP_W'(p) < count) begin
          if (!run_only_i[index] && (info_i[index][INFO_W-1-:2] == 2'(k))) begin
            walk_ok[k] = walk_ok[k] &&
                same_number(2'(k), walk_end[k], info_i[index][INFO_W-4-:EVT_NUM_W]);
            walk_end[k] = walk_end[k] + 1'b1;
          end
          if (runs_i[index][k].valid) begin
            walk_ok[k] = walk_ok[k] && (runs_i[index][k].count != '0) &&
                same_number(2'(k), walk_end[k], runs_i[index][k].first);
            walk_end[k] = walk_end[k] + runs_i[index][k].count;
          end
        end
      end
      walk_ok[k] = walk_ok[k] && same_count(2'(k), walk_end[k], entered_q[k]);
    end

    pending_ok      = 1'b1;
    tag_after_table = entered_q[KIND_VALIDATE][TAG_W-1:0];
    if (val_pend_i) begin
      pending_ok = (val_lost_pend_i ? (val_tag_i - val_lost_i) : val_tag_i) == tag_after_table;
      pending_ok = pending_ok && (!val_lost_pend_i || (val_lost_i != '0));
      tag_after_table = val_tag_i + 1'b1;
    end
    if (val_in_i.valid) begin
      pending_ok = pending_ok && (TAG_W'(val_in_i.tag - val_in_i.lost_cnt) == tag_after_table);
      tag_after_table = val_in_i.tag + 1'b1;
    end
  end

  a_inv_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!building_q || ((offer_slot == head_i[SLOT_W-1:0]) &&
                     (slot_i.run_only == run_only_i[offer_slot]) &&
                     (slot_i.rejected == rejected_i[offer_slot]) &&
                     (slot_i.runs == runs_i[offer_slot]) &&
                     (slot_i.run_only || ((slot_i.kind == info_i[offer_slot][INFO_W-1-:2]) &&
                                          (slot_i.evt_num ==
                                           info_i[offer_slot][INFO_W-4-:EVT_NUM_W]))))));

  a_inv_numbers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((&walk_ok) && pending_ok && (entered_q[KIND_SELF] == self_count_i) &&
     (entered_q[KIND_SLICE] == slice_count_i)));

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

  c_first_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) (run_valid_i && run_flags_i[RUN_FULL]));

  c_run_on_youngest :
  cover property (@(posedge clk) disable iff (!rst_n)
    (run_valid_i && !alloc_run_only_i && (used_i != '0)));

  c_slot_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    (alloc_valid_i && (next_stamp_q == STAMP_W'(NUM_SLOTS))));

  c_pointer_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) (alloc_valid_i && (next_stamp_q == '1)));

  c_two_kind_runs :
  cover property (@(posedge clk) disable iff (!rst_n)
    (slot_done_i && ((2'(slot_i.runs[0].valid) + 2'(slot_i.runs[1].valid) +
                      2'(slot_i.runs[2].valid)) >= 2'd2)));

  c_credit_stall :
  cover property (@(posedge clk) disable iff (!rst_n) (outstanding_q[0] == OUT_W'(MATCH_Q_DEPTH)));

  // Reach of the reject runs
  c_reject_taken :
  cover property (@(posedge clk) disable iff (!rst_n) glb_evt_i.reject_taken);

  c_reject_late :
  cover property (@(posedge clk) disable iff (!rst_n) glb_evt_i.reject_late);

  c_reject_unmatched :
  cover property (@(posedge clk) disable iff (!rst_n) glb_evt_i.reject_unmatched);

  c_reject_skip :
  cover property (@(posedge clk) disable iff (!rst_n) skip_valid_i);

  c_reject_drain :
  cover property (@(posedge clk) disable iff (!rst_n) (expect_taken && !to_send_q[expect_slot_q]));

  c_reject_start_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (apply_valid_i && apply_placed_i && slot_start_i && (offer_slot == apply_slot_i)));

  c_reject_then_started :
  cover property (@(posedge clk) disable iff (!rst_n) (slot_start_i && slot_i.rejected));

endmodule
