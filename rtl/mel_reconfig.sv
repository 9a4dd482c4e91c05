// Epoch handover control
//
// We accept an epoch switch for a tick X at least SWITCH_LEAD ahead, or a
// timestamp reset, only while no handover is in progress, and lock the shadow
// from then on. The toggle fires so that the time bus shows X with the new
// epoch index. The old index is released once its last legal hit has had
// D_fe + M_IN ticks to arrive and its horizon has passed the last old tick,
// plus OFF_MARGIN when the old bank has FINE_EN set, since a corrected hit
// time can lie that far past X - 1. A far horizon has passed nothing, and a
// last old tick that has itself turned far lies behind every horizon that is
// not far.
// We decide the release three cycles before release_valid, so that STATUS
// shows it from the cycle after the decision, and the lock clears in the
// release_valid cycle.
module mel_reconfig
  import mel_pkg::*;
#(
    parameter int unsigned SWITCH_LEAD = MIN_SWITCH_LEAD
) (
    input  logic       clk,
    input  logic       rst_n,
    // Shared records carry fields meant for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t       cfg_i,
    input  time_info_t time_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cmd_epoch_t cmd_epoch_i,
    input  horizon_t   horizon_i,
    output epoch_ctl_t epoch_ctl_o,
    output logic       refused_switch_o
);

  localparam int unsigned RELEASE_AHEAD = 2;

  // The last old tick turns far a little after FAR_AGE, so that a slot
  // window at or before it has turned far and reached our horizon input
  // first. The slot mark and the horizon tree take about ten cycles.
  localparam int unsigned LAST_FAR_AGE = FAR_AGE + 64;

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_PENDING = 2'd1,
    ST_SPAN    = 2'd2,
    ST_DRAIN   = 2'd3
  } state_e;

  state_e           state_q;
  logic             toggle_q;
  logic             ts_reset_q;
  logic             release_due_q;
  logic             release_tick_q;
  logic             release_q;
  logic             releasing;
  logic             refused_q;
  ts_t              toggle_at_q;
  logic             old_idx_q;
  tsx_t             last_old_q;
  logic             last_far_q;
  logic   [DFE_W:0] fe_span_q;
  tsx_t             fe_due_q;
  logic             fe_done_q;

  // Switch acceptance
  ts_t              ts_lead;
  ts_t              lead;
  logic             locked;
  logic             switch_ok;
  logic             reset_ok;

  assign ts_lead = time_info_i.ts[time_info_i.cur_idx];
  assign lead = cmd_epoch_i.switch_at - ts_lead + ts_t'(TIME_LEAD);
  assign locked = (state_q != ST_IDLE) && !release_q;
  assign switch_ok = cmd_epoch_i.switch_valid && !locked
                     && (lead >= ts_t'(SWITCH_LEAD)) && !lead[TS_W-1];
  assign reset_ok = cmd_epoch_i.ts_reset && !cmd_epoch_i.switch_valid && !locked;

  // Release conditions on the old index
  tsx_t last_corrected;
  tsx_t last_age;
  logic last_far;
  logic horizon_far;
  logic horizon_past;
  logic fe_reached;

  // The old bank stays locked until the release, so its margin is steady
  assign last_corrected = last_old_q + (cfg_i.bank[old_idx_q].fine_en ? tsx_t'(OFF_MARGIN) : '0);
  assign last_age = time_info_i.now - last_corrected;
  assign last_far = !last_age[TSX_W-1] && (last_age >= tsx_t'(LAST_FAR_AGE));
  assign horizon_far = horizon_i.valid[old_idx_q] && horizon_i.far_past[old_idx_q];
  assign horizon_past = !horizon_i.valid[old_idx_q] ||
                        (!horizon_far && (last_far_q || tsx_before(
      last_corrected, horizon_i.time_x[old_idx_q]
  )));

  // The wait is checked two ticks early, because the decision leads the
  // release tick by two
  assign fe_reached = tsx_before(fe_due_q, time_info_i.now + tsx_t'(RELEASE_AHEAD));
  assign releasing = release_due_q || release_tick_q || release_q;

  // Toggle on the tick before X: time_info leads by one tick, so the timebase
  // flips the index in time for X. We compare against X - 2 one cycle early
  // to keep the toggle registered, which holds because the timestamp
  // advances by one every cycle while a switch is pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      toggle_q    <= 1'b0;
      ts_reset_q  <= 1'b0;
      refused_q   <= 1'b0;
      toggle_at_q <= '0;
      old_idx_q   <= 1'b0;
      last_old_q  <= '0;
      last_far_q  <= 1'b0;
      fe_span_q   <= '0;
      fe_due_q    <= '0;
      fe_done_q   <= 1'b0;
    end else begin
      toggle_q   <= 1'b0;
      ts_reset_q <= 1'b0;
      refused_q  <= (cmd_epoch_i.switch_valid && !switch_ok) || (cmd_epoch_i.ts_reset && !reset_ok);

      unique case (state_q)
        ST_IDLE: begin
          // Requests are taken below
        end

        ST_PENDING: begin
          if (toggle_q) begin
            state_q <= ST_SPAN;
            old_idx_q <= time_info_i.cur_idx;
            last_old_q <= time_info_i.now;
            last_far_q <= 1'b0;
            fe_span_q <= (DFE_W + 1)'(cfg_i.bank[time_info_i.cur_idx].dfe) + (DFE_W + 1)'(M_IN);
            fe_done_q <= 1'b0;
          end else if (ts_lead == toggle_at_q) begin
            toggle_q <= 1'b1;
          end
        end

        ST_SPAN: begin
          state_q  <= ST_DRAIN;
          fe_due_q <= last_old_q + tsx_t'(fe_span_q);
        end

        default: begin
          if (release_q) begin
            state_q <= ST_IDLE;
          end else begin
            fe_done_q  <= fe_done_q || fe_reached;
            last_far_q <= last_far_q || last_far;
          end
        end
      endcase

      // Requests, taken when idle or in the release cycle
      if (switch_ok) begin
        state_q     <= ST_PENDING;
        toggle_at_q <= cmd_epoch_i.switch_at - ts_t'(2);
      end else if (reset_ok) begin
        state_q    <= ST_PENDING;
        toggle_q   <= 1'b1;
        ts_reset_q <= 1'b1;
      end
    end
  end

  // Release pipeline
  logic release_decide;

  assign release_decide = (state_q == ST_DRAIN) && fe_done_q && horizon_past && !releasing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_due_q  <= 1'b0;
      release_tick_q <= 1'b0;
      release_q      <= 1'b0;
    end else begin
      release_due_q  <= release_decide;
      release_tick_q <= release_due_q;
      release_q      <= release_tick_q;
    end
  end

  assign epoch_ctl_o.toggle        = toggle_q;
  assign epoch_ctl_o.ts_reset      = ts_reset_q;
  assign epoch_ctl_o.release_valid = release_q;
  assign epoch_ctl_o.release_idx   = old_idx_q;
  assign epoch_ctl_o.shadow_lock   = locked;
  assign epoch_ctl_o.releasing     = releasing;
  assign refused_switch_o          = refused_q;

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cmd_epoch_i.switch_valid && cmd_epoch_i.ts_reset));

  a_toggle_single :
  assert property (@(posedge clk) disable iff (!rst_n) toggle_q |=> !toggle_q);

  a_toggle_locked :
  assert property (@(posedge clk) disable iff (!rst_n) toggle_q |-> epoch_ctl_o.shadow_lock);

  a_toggle_at_x :
  assert property (@(posedge clk) disable iff (!rst_n)
    toggle_q && !ts_reset_q |-> ts_lead == toggle_at_q + ts_t'(1));

  a_lock_through_release_tick :
  assert property (@(posedge clk) disable iff (!rst_n) release_tick_q |-> epoch_ctl_o.shadow_lock);

  a_unlock_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_q |-> !epoch_ctl_o.shadow_lock);

  a_release_announced :
  assert property (@(posedge clk) disable iff (!rst_n) release_q |-> $past(
      release_due_q, 2
  ) && $past(
      epoch_ctl_o.shadow_lock
  ));

  a_release_old_idx :
  assert property (@(posedge clk) disable iff (!rst_n) release_q |-> old_idx_q != time_info_i.cur_idx);

  a_release_after_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
    (release_decide && !last_far_q) |-> !horizon_i.valid[old_idx_q] || tsx_before(
      last_old_q + (cfg_i.bank[old_idx_q].fine_en ? tsx_t'(OFF_MARGIN) : tsx_t'(0)),
      horizon_i.time_x[old_idx_q]
  ));

  a_release_never_far :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_decide |-> !(horizon_i.valid[old_idx_q] && horizon_i.far_past[old_idx_q]));

  a_last_far_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    ($past(last_far_q) && !last_far_q) |-> $past(toggle_q && (state_q == ST_PENDING)));

  a_release_after_fe :
  assert property (@(posedge clk) disable iff (!rst_n) release_q |-> last_far_q || !tsx_before(
      time_info_i.now, fe_due_q
  ));

  a_lock_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      epoch_ctl_o.shadow_lock
  ) |-> $past(
      cmd_epoch_i.switch_valid || cmd_epoch_i.ts_reset
  ));

  a_unlock_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      epoch_ctl_o.shadow_lock
  ) |-> release_q);

  a_no_refuse_and_lock :
  assert property (@(posedge clk) disable iff (!rst_n) refused_switch_o |-> !$rose(
      epoch_ctl_o.shadow_lock
  ));
`endif

endmodule
