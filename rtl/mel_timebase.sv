// Tick counter, epoch records, time bus and validation time
//
// We keep the time state one tick ahead of the time bus and register the bus
// from it. A toggle from the reconfiguration unit is registered into the
// leading state, so the new epoch starts two ticks after the toggle cycle.
// Decoded VALIDATEs pass a three-stage pipeline that adds the phase, takes off
// the path compensation and converts the result to the current timeline.
module mel_timebase
  import mel_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Only the compensation fields and the toggle and release controls are
    // used here, the rest of both structs serves other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                cfg_i,
    input  epoch_ctl_t          epoch_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cmd_val_t            cmd_val_i,
    output logic       [TS_W:0] time_bus_o,
    output time_info_t          time_info_o,
    output val_req_t            val_req_o
);

  // Leading time state
  time_info_t lead_q;
  time_info_t lead_released;
  time_info_t lead_d;
  logic       next_idx;

  assign next_idx = !lead_q.cur_idx;

  // A toggle in cycle c is applied to the state of tick c + 2, which is the
  // first tick the time bus shows with the new index. Keeping time_info_o a
  // plain register spares its wide fan-out any logic in front of it.
  always_comb begin
    lead_released = lead_q;
    if (epoch_ctl_i.release_valid && epoch_ctl_i.release_idx != lead_q.cur_idx) begin
      lead_released.live[epoch_ctl_i.release_idx] = 1'b0;
    end

    lead_d       = lead_released;
    lead_d.now   = lead_released.now + 1'b1;
    lead_d.ts[0] = lead_released.ts[0] + 1'b1;
    lead_d.ts[1] = lead_released.ts[1] + 1'b1;

    if (epoch_ctl_i.toggle) begin
      lead_d.cur_idx             = next_idx;
      lead_d.live[next_idx]      = 1'b1;
      lead_d.epoch_num[next_idx] = lead_q.epoch_num[lead_q.cur_idx] + 1'b1;
      if (epoch_ctl_i.ts_reset) begin
        lead_d.base[next_idx] = lead_d.now[TS_W-1:0];
        lead_d.ts[next_idx]   = '0;
      end else begin
        lead_d.base[next_idx] = lead_q.base[lead_q.cur_idx];
        lead_d.ts[next_idx]   = lead_d.ts[lead_q.cur_idx];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q       <= '0;
      lead_q.now   <= TSX_W'(TIME_LEAD);
      lead_q.ts[0] <= TS_W'(TIME_LEAD);
      lead_q.ts[1] <= TS_W'(TIME_LEAD);
      lead_q.live  <= 2'b01;
      time_bus_o   <= '0;
    end else begin
      lead_q     <= lead_d;
      time_bus_o <= {lead_q.cur_idx, lead_q.ts[lead_q.cur_idx]};
    end
  end

  assign time_info_o = lead_q;

  // Validation time
  logic              add_valid_q;
  logic              add_vsrc_q;
  logic [ TAG_W-1:0] add_tag_q;
  logic [ TAG_W-1:0] add_lost_q;
  tsx_t              add_sum_q;
  logic [COMP_W-1:0] add_comp_q;
  logic              sub_valid_q;
  logic              sub_vsrc_q;
  logic [ TAG_W-1:0] sub_tag_q;
  logic [ TAG_W-1:0] sub_lost_q;
  tsx_t              sub_v_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_vsrc_q  <= 1'b0;
      add_tag_q   <= '0;
      add_lost_q  <= '0;
      add_sum_q   <= '0;
      add_comp_q  <= '0;
      sub_valid_q <= 1'b0;
      sub_vsrc_q  <= 1'b0;
      sub_tag_q   <= '0;
      sub_lost_q  <= '0;
      sub_v_q     <= '0;
      val_req_o   <= '0;
    end else begin
      add_valid_q <= cmd_val_i.valid;
      add_vsrc_q <= cmd_val_i.vsrc;
      add_tag_q <= cmd_val_i.tag;
      add_lost_q <= cmd_val_i.lost_cnt;
      add_sum_q <= cmd_val_i.stamp + TSX_W'(cmd_val_i.phase);
      add_comp_q <= (cmd_val_i.vsrc == VSRC_FOCAL) ? cfg_i.glb.comp_focal : cfg_i.glb.comp_gamma;

      sub_valid_q <= add_valid_q;
      sub_vsrc_q <= add_vsrc_q;
      sub_tag_q <= add_tag_q;
      sub_lost_q <= add_lost_q;
      sub_v_q <= add_sum_q - TSX_W'(add_comp_q);

      // The base comes from the leading state, so the header timestamp is
      // in the timeline of the tick in which val_req_o is valid.
      val_req_o.valid <= sub_valid_q;
      val_req_o.vsrc <= sub_vsrc_q;
      val_req_o.tag <= sub_tag_q;
      val_req_o.lost_cnt <= sub_lost_q;
      val_req_o.v <= sub_v_q;
      val_req_o.v_ts <= sub_v_q[TS_W-1:0] - lead_q.base[lead_q.cur_idx];
    end
  end

`ifndef SYNTHESIS
  a_now_counts :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> time_info_o.now == $past(
      time_info_o.now
  ) + 1'b1)
  else $error("tick counter did not advance by one");

  logic [TS_W:0] bus_expected;

  assign bus_expected = {
    time_info_o.cur_idx, time_info_o.now[TS_W-1:0] - time_info_o.base[time_info_o.cur_idx]
  };

  a_bus_follows_info :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> time_bus_o == $past(bus_expected))
  else $error("time bus does not show the tick announced by time_info");

  for (genvar e = 0; e < 2; e++) begin : g_epoch_check
    a_ts_matches_base :
    assert property (@(posedge clk) disable iff (!rst_n)
      time_info_o.ts[e] == time_info_o.now[TS_W-1:0] - time_info_o.base[e])
    else $error("timestamp of index %0d is off its base", e);
  end

  a_current_live :
  assert property (@(posedge clk) disable iff (!rst_n) time_info_o.live[time_info_o.cur_idx])
  else $error("current epoch index is not live");

  a_toggle_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_ctl_i.toggle |=> !epoch_ctl_i.toggle)
  else $error("toggle held for more than one cycle");

  a_toggle_free_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_ctl_i.toggle |-> !lead_released.live[next_idx])
  else $error("toggle onto an epoch index that is still live");

  a_ts_reset_with_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_ctl_i.ts_reset |-> epoch_ctl_i.toggle)
  else $error("timestamp reset without a toggle");

  a_release_old_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_ctl_i.release_valid |-> epoch_ctl_i.release_idx != lead_q.cur_idx)
  else $error("release of the current epoch index");

  a_val_latency :
  assert property (@(posedge clk) disable iff (!rst_n) val_req_o.valid |-> $past(
      cmd_val_i.valid, 3
  ))
  else $error("validation request without a decoder validation three cycles earlier");
`endif

endmodule
