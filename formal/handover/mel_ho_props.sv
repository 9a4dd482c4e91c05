// Epoch handover checks for formal and for binding into simulation
module mel_ho_props
  import mel_pkg::*;
#(
    // The environment keeps the horizon of a live epoch at most this many
    // ticks behind the current tick
    parameter int unsigned HORIZON_AGE_MAX = 2 ** 15,
    // Set where the environment is known to keep that rule, as in the formal
    // harness, which then proves that the rule held. The top-level bind
    // clears it, since a testbench may stall the lanes for any time.
    parameter bit          HORIZON_AGE_KEPT = 1'b1,
    parameter int unsigned SWITCH_LEAD = MIN_SWITCH_LEAD
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic       [ TS_W:0] time_bus_i,
    input cmd_epoch_t           cmd_epoch_i,
    input horizon_t             horizon_i,
    input logic                 refused_switch_i,
    input cfg_t                 cfg_i,
    input logic                 refused_write_i,
    // Shared records carry fields meant for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input time_info_t           time_info_i,
    input reg_req_t             reg_req_i,
    input epoch_ctl_t           epoch_ctl_i,
    input mask_req_t            mask_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // State of the reconfiguration unit, for the induction invariants
    input logic       [    1:0] reconfig_state_i,
    input ts_t                  toggle_at_i,
    input tsx_t                 last_old_i,
    input tsx_t                 last_corrected_i,
    input logic                 last_far_i,
    input logic       [DFE_W:0] fe_span_i,
    input tsx_t                 fe_due_i,
    input logic                 fe_done_i,
    input logic                 release_due_i,
    input logic                 release_tick_i,
    // MASK_ADDR bits 6 and 5 as the configuration unit holds them
    input logic                 mask_hot_i,
    input logic                 mask_offset_i
);

  localparam int unsigned RESET_TO_BUS = 3;
  localparam int unsigned REFUSE_DELAY = 4;
  localparam int unsigned PROGRESS_BOUND = 3;
  localparam logic [REG_ADDR_W-1:0] ADDR_MASK_ADDR = 8'h08;
  localparam logic [REG_ADDR_W-1:0] ADDR_MASK_DATA = 8'h09;
  localparam logic [REG_ADDR_W-1:0] ADDR_SHADOW_BASE = 8'h10;
  localparam logic [REG_ADDR_W-1:0] ADDR_FINE_EN = 8'h20;

  // Current tick on the internal timeline
  tsx_t tick;
  ts_t  bus_ts;
  logic bus_idx;

  assign tick    = time_info_i.now - tsx_t'(TIME_LEAD);
  assign bus_ts  = time_bus_i[TS_W-1:0];
  assign bus_idx = time_bus_i[TS_W];

  // Acceptance by the rule of the specification. The lock is already clear
  // in the release cycle, so a request there is taken.
  ts_t  lead;
  logic lead_ok;
  logic request;
  logic accept;
  logic lock_q;
  logic lock_now;

  assign lead     = cmd_epoch_i.switch_at - bus_ts;
  assign lead_ok  = (lead >= ts_t'(SWITCH_LEAD)) && !lead[TS_W-1];
  assign request  = cmd_epoch_i.switch_valid || cmd_epoch_i.ts_reset;
  assign lock_now = lock_q && !epoch_ctl_i.release_valid;
  assign accept   = !lock_now && (cmd_epoch_i.switch_valid ? lead_ok : cmd_epoch_i.ts_reset);

  // Handover in progress
  logic          pending_q;
  logic          is_reset_q;
  ts_t           target_q;
  logic [   1:0] reset_age_q;
  logic [   1:0] toggles_q;
  logic          switched_q;
  logic          old_idx_q;
  tsx_t          last_old_q;
  logic          refuse_expected_q;
  logic [TS_W:0] bus_prev_q;
  logic          bus_changed;
  logic          bus_seen_q;

  assign bus_changed = bus_seen_q && (bus_idx != bus_prev_q[TS_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q            <= 1'b0;
      pending_q         <= 1'b0;
      is_reset_q        <= 1'b0;
      target_q          <= '0;
      reset_age_q       <= '0;
      toggles_q         <= '0;
      switched_q        <= 1'b0;
      old_idx_q         <= 1'b0;
      last_old_q        <= '0;
      refuse_expected_q <= 1'b0;
      bus_prev_q        <= '0;
      bus_seen_q        <= 1'b0;
    end else begin
      refuse_expected_q <= request && !accept;
      bus_prev_q        <= time_bus_i;
      bus_seen_q        <= 1'b1;

      if (reset_age_q != '1) begin
        reset_age_q <= reset_age_q + 1'b1;
      end
      if (epoch_ctl_i.toggle && toggles_q != '1) begin
        toggles_q <= toggles_q + 1'b1;
      end

      if (bus_changed) begin
        pending_q  <= 1'b0;
        switched_q <= 1'b1;
        old_idx_q  <= bus_prev_q[TS_W];
        last_old_q <= tick - tsx_t'(1);
      end

      if (epoch_ctl_i.release_valid) begin
        lock_q     <= 1'b0;
        switched_q <= 1'b0;
      end

      if (accept) begin
        lock_q      <= 1'b1;
        pending_q   <= 1'b1;
        is_reset_q  <= cmd_epoch_i.ts_reset;
        target_q    <= cmd_epoch_i.switch_at;
        reset_age_q <= '0;
        toggles_q   <= '0;
        switched_q  <= 1'b0;
      end
    end
  end

  // Last claimable old tick turned far
  // Once it lies LAST_FAR_AGE ticks back, every window start at or before it
  // is far, so a horizon that is not far has passed it
  localparam int unsigned LAST_FAR_AGE = FAR_AGE + 64;

  tsx_t last_age;
  logic last_far;
  logic last_far_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_far_q <= 1'b0;
    end else begin
      last_far_q <= switched_q && !bus_changed && last_far;
    end
  end

  // Release conditions of the old epoch. The unit decides three cycles
  // before release_valid, so the horizon is kept for three cycles. With
  // FINE_EN set in the old bank a corrected hit time reaches OFF_MARGIN ticks
  // past X - 1, and the horizon must pass that tick. The end of the D_fe wait
  // is kept once passed, because a stall can hold the drain past 2^17 ticks,
  // where the modular compare turns back.
  tsx_t       fe_due;
  logic       fe_passed;
  logic       fe_passed_q;
  tsx_t       last_claimable;
  logic       horizon_past;
  logic [2:0] horizon_past_q;
  logic       release_ready;
  logic [2:0] ready_cycles_q;

  assign fe_due = last_old_q + tsx_t'(cfg_i.bank[old_idx_q].dfe) + tsx_t'(M_IN);
  assign fe_passed = fe_passed_q || !tsx_before(tick, fe_due);
  assign last_claimable = last_old_q + (cfg_i.bank[old_idx_q].fine_en ? tsx_t'(OFF_MARGIN) : '0);
  assign last_age = tick - last_claimable;
  assign last_far = last_far_q || (!last_age[TSX_W-1] && (last_age >= tsx_t'(LAST_FAR_AGE)));
  assign horizon_past = !horizon_i.valid[old_idx_q] ||
                        (!horizon_i.far_past[old_idx_q] && (last_far || tsx_before(
      last_claimable, horizon_i.time_x[old_idx_q]
  )));
  assign release_ready = lock_q && switched_q && !tsx_before(tick, fe_due) && horizon_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_passed_q    <= 1'b0;
      horizon_past_q <= '0;
      ready_cycles_q <= '0;
    end else begin
      fe_passed_q    <= switched_q && !bus_changed && fe_passed;
      horizon_past_q <= {horizon_past_q[1:0], horizon_past};
      if (!release_ready || epoch_ctl_i.release_valid) begin
        ready_cycles_q <= '0;
      end else if (ready_cycles_q != '1) begin
        ready_cycles_q <= ready_cycles_q + 1'b1;
      end
    end
  end

  // Shadow writes while locked
  logic                    shadow_write;
  logic                    locked_write;
  logic [REFUSE_DELAY-1:0] locked_write_q;
  logic                    locked_mask_q;
  logic                    release_prev_q;
  logic                    release_idx_prev_q;
  cfg_t                    cfg_prev_q;
  cfg_t                    cfg_expected;
  logic [             1:0] live_prev_q;

  // A MASK_DATA write is refused while locked unless MASK_ADDR bit 6 is set.
  // With bit 6 clear it reaches a configured mask bank or, with bit 5, an
  // offset bank. Bits 6 and 5 together address no bank, and such a write is
  // neither carried out nor counted.
  logic mask_hot_q;
  logic mask_offset_q;
  logic mask_data_write;
  logic bank_write;
  logic locked_mask_write;
  logic no_bank_write;
  logic [REFUSE_DELAY-1:0] no_bank_write_q;

  assign shadow_write = reg_req_i.valid && reg_req_i.write &&
                        ((reg_req_i.addr[7:3] == ADDR_SHADOW_BASE[7:3]) ||
                         (reg_req_i.addr == ADDR_FINE_EN));
  assign mask_data_write = reg_req_i.valid && reg_req_i.write && (reg_req_i.addr == ADDR_MASK_DATA);
  assign bank_write = mask_data_write && !mask_hot_q;
  assign locked_write = (shadow_write || bank_write) && lock_now;
  assign locked_mask_write = mask_data_write && lock_now;
  assign no_bank_write = mask_data_write && mask_hot_q && mask_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_hot_q      <= 1'b0;
      mask_offset_q   <= 1'b0;
      no_bank_write_q <= '0;
    end else begin
      no_bank_write_q <= {no_bank_write_q[REFUSE_DELAY-2:0], no_bank_write};
      if (reg_req_i.valid && reg_req_i.write && (reg_req_i.addr == ADDR_MASK_ADDR)) begin
        mask_hot_q    <= reg_req_i.data[6];
        mask_offset_q <= reg_req_i.data[5];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_write_q     <= '0;
      locked_mask_q      <= 1'b0;
      release_prev_q     <= 1'b0;
      release_idx_prev_q <= 1'b0;
      cfg_prev_q         <= CFG_DEFAULT;
      live_prev_q        <= '0;
    end else begin
      locked_write_q     <= {locked_write_q[REFUSE_DELAY-2:0], locked_write};
      locked_mask_q      <= locked_mask_write;
      release_prev_q     <= epoch_ctl_i.release_valid;
      release_idx_prev_q <= epoch_ctl_i.release_idx;
      cfg_prev_q         <= cfg_i;
      live_prev_q        <= time_info_i.live;
    end
  end

  always_comb begin
    cfg_expected = cfg_prev_q;
    if (release_prev_q) begin
      cfg_expected.bank[release_idx_prev_q] = cfg_prev_q.bank[!release_idx_prev_q];
    end
  end

  // Acceptance, refusal and the lock
  a_lock_window :
  assert property (@(posedge clk) disable iff (!rst_n) (epoch_ctl_i.shadow_lock == lock_now));

  // The release is announced two cycles ahead, for STATUS
  a_release_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
    (epoch_ctl_i.releasing == (release_due_i || release_tick_i || epoch_ctl_i.release_valid)));

  a_refusal_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (refused_switch_i == refuse_expected_q));

  // One toggle per handover, onto a free index
  a_one_toggle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!epoch_ctl_i.toggle || (lock_q && (toggles_q == '0))));

  a_toggle_free_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!epoch_ctl_i.toggle || !time_info_i.live[!time_info_i.cur_idx]));

  // The time bus changes epoch only at the commanded tick
  a_bus_change_commanded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bus_changed || (pending_q &&
     (is_reset_q ? ((bus_ts == '0) && (reset_age_q == 2'(RESET_TO_BUS - 1))) :
                   ((bus_ts == target_q) && (bus_ts == bus_prev_q[TS_W-1:0] + 1'b1))))));

  a_switch_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(pending_q && !is_reset_q && (bus_ts == target_q)) || bus_changed));

  a_reset_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(pending_q && is_reset_q && (reset_age_q == 2'(RESET_TO_BUS - 1))) || bus_changed));

  // Release of the old epoch
  a_release_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!epoch_ctl_i.release_valid ||
     (lock_q && switched_q && (toggles_q == 2'd1) && (epoch_ctl_i.release_idx == old_idx_q))));

  a_release_after_fe :
  assert property (@(posedge clk) disable iff (!rst_n) (!epoch_ctl_i.release_valid || fe_passed));

  a_release_after_horizon :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!epoch_ctl_i.release_valid || horizon_past_q[2]));

  a_release_progress :
  assert property (@(posedge clk) disable iff (!rst_n) (ready_cycles_q <= 3'(PROGRESS_BOUND)));

  // Banks of live epochs and writes while locked
  for (genvar e = 0; e < 2; e++) begin : g_bank
    a_live_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(time_info_i.live[e] && live_prev_q[e]) || (cfg_i.bank[e] == cfg_prev_q.bank[e])));
  end

  a_locked_write_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!locked_write_q[0] || (cfg_i == cfg_expected)));

  a_locked_mask_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!locked_mask_q || !mask_req_i.write || (mask_req_i.hot && !mask_req_i.offset)));

  a_no_bank_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!mask_req_i.valid || !(mask_req_i.hot && mask_req_i.offset)));

  a_no_bank_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!no_bank_write_q[REFUSE_DELAY-1] || !refused_write_i));

  a_locked_write_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!locked_write_q[REFUSE_DELAY-1] || refused_write_i));

  // Judgement deadlines of the hits stamped under each index
  // A hit stamped at tick s can be accepted up to D_fe ticks later and matched
  // M_IN ticks after that, so its index must stay live and unreleased until
  // s + D_fe + M_IN. The deadline of the latest stamp covers all earlier ones.
  logic [1:0] deadline_valid_q;
  tsx_t [1:0] deadline_q;
  logic [1:0] deadline_open;
  logic       toggle_prev_q;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      deadline_open[e] = deadline_valid_q[e] && !tsx_before(deadline_q[e], tick);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_valid_q <= '0;
      deadline_q       <= '0;
      toggle_prev_q    <= 1'b0;
    end else begin
      toggle_prev_q <= epoch_ctl_i.toggle;
      for (int e = 0; e < 2; e++) begin
        if (bus_idx == 1'(e)) begin
          deadline_valid_q[e] <= 1'b1;
          deadline_q[e]       <= tick + tsx_t'(cfg_i.bank[e].dfe) + tsx_t'(M_IN);
        end else if (tsx_before(deadline_q[e], tick)) begin
          deadline_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // Hits of the old index
  for (genvar e = 0; e < 2; e++) begin : g_judge
    a_judge_no_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(epoch_ctl_i.release_valid && (epoch_ctl_i.release_idx == 1'(e))) || !deadline_open[e]));

    a_judge_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!deadline_valid_q[e] || time_info_i.live[e]));
  end

  // Induction invariants
  // These tie the checker state to the timebase and the reconfiguration unit
  // so that the unbounded proof needs only a few steps.
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_PENDING = 2'd1;
  localparam logic [1:0] STATE_SPAN = 2'd2;
  localparam logic [1:0] STATE_DRAIN = 2'd3;
  localparam int unsigned DRAIN_TICKS_MAX = HORIZON_AGE_MAX + OFF_MARGIN + 5;

  logic           old_idx;
  logic [DFE_W:0] old_span;
  tsx_t           old_margin;
  tsx_t           drain_ticks;
  logic           bus_turn;
  logic           in_switch;
  ts_t            toggle_lead;

  assign old_idx     = epoch_ctl_i.release_idx;
  assign old_span    = (DFE_W + 1)'(cfg_i.bank[old_idx].dfe) + (DFE_W + 1)'(M_IN);
  assign old_margin  = cfg_i.bank[old_idx].fine_en ? tsx_t'(OFF_MARGIN) : '0;
  assign drain_ticks = time_info_i.now - last_old_i;
  assign bus_turn    = (reconfig_state_i == STATE_DRAIN) && pending_q;
  assign in_switch   = (reconfig_state_i == STATE_SPAN) || (reconfig_state_i == STATE_DRAIN);
  assign toggle_lead = toggle_at_i - time_info_i.ts[time_info_i.cur_idx];

  // Horizon age rule of the old epoch, kept over the drain so far
  tsx_t horizon_age;
  logic age_rule;
  logic age_kept;
  logic age_kept_q;

  assign horizon_age = tick - horizon_i.time_x[old_idx];
  assign age_rule = !horizon_i.far_past[old_idx] &&
                    (!horizon_i.valid[old_idx] || (horizon_age <= tsx_t'(HORIZON_AGE_MAX)));
  assign age_kept = age_kept_q && age_rule;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_kept_q <= 1'b1;
    end else begin
      age_kept_q <= (reconfig_state_i != STATE_DRAIN) || age_kept;
    end
  end

  a_age_rule_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (!HORIZON_AGE_KEPT || age_kept));

  a_inv_time_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((bus_idx == (time_info_i.cur_idx ^ toggle_prev_q)) &&
     (bus_ts == time_info_i.ts[bus_idx] - 1'b1)));

  a_inv_bus_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bus_seen_q || bus_turn ||
     (bus_prev_q == {bus_idx, bus_ts - 1'b1})));

  a_inv_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bus_seen_q || ((reconfig_state_i == STATE_IDLE) && !toggle_prev_q)));

  for (genvar e = 0; e < 2; e++) begin : g_inv_base
    a_inv_ts_base :
    assert property (@(posedge clk) disable iff (!rst_n)
      (time_info_i.ts[e] == time_info_i.now[TS_W-1:0] - time_info_i.base[e]));
  end

  a_inv_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (time_info_i.live[time_info_i.cur_idx] &&
     (time_info_i.live[!time_info_i.cur_idx] == in_switch)));

  a_inv_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((!epoch_ctl_i.toggle || (reconfig_state_i == STATE_PENDING)) &&
     (!epoch_ctl_i.ts_reset || epoch_ctl_i.toggle) &&
     (!epoch_ctl_i.release_valid || (reconfig_state_i == STATE_DRAIN)) &&
     (!toggle_prev_q || (reconfig_state_i == STATE_SPAN))));

  a_inv_checker_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((lock_q || (!pending_q && !switched_q)) &&
     (!pending_q || !switched_q) &&
     (!lock_q || pending_q || switched_q) &&
     (!switched_q || ((reconfig_state_i == STATE_DRAIN) && (toggles_q == 2'd1) &&
                      (old_idx_q == old_idx) && (last_old_q == last_old_i)))));

  a_inv_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!((reconfig_state_i == STATE_PENDING) && !epoch_ctl_i.toggle) ||
     (pending_q && !is_reset_q && (toggles_q == '0) && (target_q == toggle_at_i + ts_t'(2)) &&
      !toggle_lead[TS_W-1])));

  a_inv_toggle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!epoch_ctl_i.toggle ||
     (pending_q && (toggles_q == '0) && (is_reset_q == epoch_ctl_i.ts_reset) &&
      (is_reset_q ? (reset_age_q == '0) :
                    ((target_q == toggle_at_i + ts_t'(2)) &&
                     (time_info_i.ts[time_info_i.cur_idx] == toggle_at_i + ts_t'(1)))))));

  a_inv_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(reconfig_state_i == STATE_SPAN) ||
     (pending_q && (toggles_q == 2'd1) && (old_idx == !time_info_i.cur_idx) &&
      (last_old_i == time_info_i.now - 1'b1) && (fe_span_i == old_span) &&
      (last_corrected_i == last_old_i + old_margin) && !last_far_i && !last_far_q &&
      (is_reset_q ? ((reset_age_q == 2'd1) && (time_info_i.ts[time_info_i.cur_idx] == '0)) :
                    (time_info_i.ts[time_info_i.cur_idx] == target_q)))));

  a_inv_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(reconfig_state_i == STATE_DRAIN) ||
     ((toggles_q == 2'd1) && (old_idx == !time_info_i.cur_idx) && (fe_span_i == old_span) &&
      (last_corrected_i == last_old_i + old_margin) &&
      (fe_due_i == last_old_i + tsx_t'(fe_span_i)) &&
      (!deadline_valid_q[old_idx] || (deadline_q[old_idx] == fe_due_i)))));

  // We check this only while the old horizon has kept the age rule for the
  // whole drain. A testbench that stalls the lanes for longer holds that
  // horizon back, and the drain can then outlast the bound, set the far marks
  // and wrap the tick counts.
  a_inv_drain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(reconfig_state_i == STATE_DRAIN) || !age_kept ||
     (!last_far_i && !last_far_q &&
      (drain_ticks >= tsx_t'(2)) && (drain_ticks <= tsx_t'(DRAIN_TICKS_MAX)) &&
      (fe_done_i == (drain_ticks >= tsx_t'(fe_span_i))) &&
      (!epoch_ctl_i.release_valid || (drain_ticks >= tsx_t'(fe_span_i) + tsx_t'(3))) &&
      ((ready_cycles_q == '0) || (drain_ticks >= tsx_t'(fe_span_i) + tsx_t'(2))) &&
      (drain_ticks != tsx_t'(DRAIN_TICKS_MAX) || epoch_ctl_i.release_valid))));

  a_inv_bus_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bus_turn ||
     (bus_seen_q && !epoch_ctl_i.release_valid && (drain_ticks == tsx_t'(2)) &&
      (bus_prev_q[TS_W] == old_idx) &&
      (bus_prev_q[TS_W-1:0] == time_info_i.ts[old_idx] - ts_t'(2)) &&
      (is_reset_q ? (reset_age_q == 2'd2) : (bus_ts == target_q)))));

  a_inv_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bus_seen_q || bus_turn ||
     (deadline_valid_q[bus_idx] &&
      (deadline_q[bus_idx] == tick - 1'b1 + tsx_t'(cfg_i.bank[bus_idx].dfe) + tsx_t'(M_IN)))));

  a_inv_mask_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((mask_hot_i == mask_hot_q) && (mask_offset_i == mask_offset_q)));

  a_inv_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((ready_cycles_q <= 3'd3) && ((ready_cycles_q != 3'd3) || epoch_ctl_i.release_valid) &&
     ((ready_cycles_q < 3'd2) || release_tick_i || epoch_ctl_i.release_valid) &&
     ((ready_cycles_q == '0) || release_due_i || release_tick_i || epoch_ctl_i.release_valid) &&
     ((ready_cycles_q == '0) || ((reconfig_state_i == STATE_DRAIN) && switched_q))));

  // The release pipeline runs in the drain, one stage at a time, after the
  // wait and the horizon have passed
  a_inv_release_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((!release_due_i || ((reconfig_state_i == STATE_DRAIN) && switched_q && fe_done_i &&
                         horizon_past_q[0] && !release_tick_i && !epoch_ctl_i.release_valid)) &&
     (!release_tick_i || ((reconfig_state_i == STATE_DRAIN) && switched_q && fe_done_i &&
                          horizon_past_q[1] && !epoch_ctl_i.release_valid))));

  // Reach
  c_switch_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) (accept && cmd_epoch_i.switch_valid));

  c_switch_late_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    (cmd_epoch_i.switch_valid && !lock_q && !lead_ok));

  c_second_switch_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    (cmd_epoch_i.switch_valid && pending_q && !is_reset_q));

  c_switch_on_bus :
  cover property (@(posedge clk) disable iff (!rst_n) (bus_changed && !is_reset_q));

  c_reset_on_bus :
  cover property (@(posedge clk) disable iff (!rst_n) (bus_changed && is_reset_q));

  c_switch_refused_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) (cmd_epoch_i.switch_valid && switched_q));

  c_release_held_by_horizon :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lock_q && switched_q && !is_reset_q && !tsx_before(
      tick, fe_due
  ) && !horizon_past));

  c_old_hit_judged_after_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
    (switched_q && !is_reset_q && deadline_open[old_idx_q]));

  c_switch_release :
  cover property (@(posedge clk) disable iff (!rst_n) (epoch_ctl_i.release_valid && !is_reset_q));

  c_reset_release :
  cover property (@(posedge clk) disable iff (!rst_n) (epoch_ctl_i.release_valid && is_reset_q));

  c_switch_after_release :
  cover property (@(posedge clk) disable iff (!rst_n)
    (accept && cmd_epoch_i.switch_valid && (toggles_q == 2'd1)));

  c_request_at_release :
  cover property (@(posedge clk) disable iff (!rst_n) (accept && epoch_ctl_i.release_valid));

  c_write_at_release :
  cover property (@(posedge clk) disable iff (!rst_n) (shadow_write && epoch_ctl_i.release_valid));

  c_locked_write :
  cover property (@(posedge clk) disable iff (!rst_n) locked_write_q[REFUSE_DELAY-1]);

  c_release_held_by_margin :
  cover property (@(posedge clk) disable iff (!rst_n)
    (lock_q && switched_q && !tsx_before(tick, fe_due) && horizon_i.valid[old_idx_q] &&
     tsx_before(last_old_q, horizon_i.time_x[old_idx_q]) && !horizon_past));

  c_fine_release :
  cover property (@(posedge clk) disable iff (!rst_n)
    (epoch_ctl_i.release_valid && cfg_i.bank[old_idx_q].fine_en && !is_reset_q));

  c_locked_fine_en_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    (locked_write && (reg_req_i.addr == ADDR_FINE_EN) &&
     (reg_req_i.data[0] != cfg_i.bank[!time_info_i.cur_idx].fine_en)));

  c_locked_offset_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    (locked_mask_write && mask_offset_q && !mask_hot_q));

endmodule
