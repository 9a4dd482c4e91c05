// Formal harness of the validation table at four slots, two sources and one strip group
module mel_vt_formal
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC   = 2,
    parameter int unsigned NUM_SG    = 1,
    // verilator lint_off VARHIDDEN
    parameter int unsigned NUM_SLOTS = 4
    // verilator lint_on VARHIDDEN
) (
    input logic                     clk,
    input cfg_t                     cfg_i,
    input cmd_epoch_t               cmd_epoch_i,
    input cmd_val_t                 cmd_val_i,
    input logic       [ NUM_SG-1:0] prompt_i,
    input logic       [NUM_SRC-1:0] credit_i,
    input logic       [NUM_SRC-1:0] ne_i,
    input logic                     slot_start_i,
    input logic                     slot_done_i
);

  // The decoder stamps bit 15 of the frame, 20 ticks before it reports the
  // VALIDATE, and time_info leads the time bus by one tick.
  localparam int unsigned STAMP_AGE = 21;
  localparam int unsigned FRAME_CYCLES = 16;

  // VALIDATEs come every five cycles instead of every frame. That is the
  // shortest spacing at which the table has taken a VALIDATE and its lost
  // run before the next arrives, with a self-validation in every other tick.
  localparam int unsigned VAL_SPACING = 5;
  localparam int unsigned VAL_AGE_MAX = 15;
  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);

  // Short D_fe and slices, so windows complete inside the bound
  localparam int unsigned DFE_MAX = 7;
  localparam int unsigned SLICE_MIN = 4;

  // Banks of the concrete runs
  localparam epoch_cfg_t BANK_LONG = '{
      latency: LAT_W'(60),
      window: WIN_W'(9),
      mode: MODE_VALIDATED,
      lanes_m1: 2'd0,
      dfe: DFE_W'(3),
      slice_len: SLICE_W'(256),
      self_delay: SELF_DELAY_W'(0),
      self_holdoff: HOLDOFF_W'(0)
  };
  localparam epoch_cfg_t BANK_SHORT = '{
      latency: LAT_W'(0),
      window: WIN_W'(3),
      mode: MODE_VALIDATED,
      lanes_m1: 2'd1,
      dfe: DFE_W'(6),
      slice_len: SLICE_W'(256),
      self_delay: SELF_DELAY_W'(0),
      self_holdoff: HOLDOFF_W'(0)
  };
  localparam epoch_cfg_t BANK_SELF = '{
      latency: LAT_W'(10),
      window: WIN_W'(4),
      mode: MODE_SELF,
      lanes_m1: 2'd0,
      dfe: DFE_W'(2),
      slice_len: SLICE_W'(256),
      self_delay: SELF_DELAY_W'(0),
      self_holdoff: HOLDOFF_W'(0)
  };
  localparam epoch_cfg_t BANK_SELF_LATE = '{
      latency: LAT_W'(2),
      window: WIN_W'(5),
      mode: MODE_SELF,
      lanes_m1: 2'd0,
      dfe: DFE_W'(1),
      slice_len: SLICE_W'(256),
      self_delay: SELF_DELAY_W'(9),
      self_holdoff: HOLDOFF_W'(1)
  };
  localparam epoch_cfg_t BANK_SLICE = '{
      latency: LAT_W'(0),
      window: WIN_W'(0),
      mode: MODE_TRIGGERLESS,
      lanes_m1: 2'd1,
      dfe: DFE_W'(0),
      slice_len: SLICE_W'(SLICE_MIN),
      self_delay: SELF_DELAY_W'(0),
      self_holdoff: HOLDOFF_W'(0)
  };

  // Prompt bits reach the table two ticks after the pins
  localparam int unsigned PROMPT_DELAY = 2;

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Time source and epoch control
  epoch_ctl_t          epoch_ctl;
  logic                refused_switch;
  horizon_t            horizon;
  time_info_t          time_info;
  val_req_t            val_req;
  logic       [TS_W:0] time_bus;

  mel_timebase u_timebase (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (cfg_i),
      .epoch_ctl_i(epoch_ctl),
      .cmd_val_i  (cmd_val_i),
      .time_bus_o (time_bus),
      .time_info_o(time_info),
      .val_req_o  (val_req)
  );

  mel_reconfig u_reconfig (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg_i),
      .time_info_i     (time_info),
      .cmd_epoch_i     (cmd_epoch_i),
      .horizon_i       (horizon),
      .epoch_ctl_o     (epoch_ctl),
      .refused_switch_o(refused_switch)
  );

  // Device under test
  bcast_t     bcast;
  slot_info_t slot_info;
  glb_evt_t   glb_evt;

  mel_validation_table #(
      .NUM_SRC  (NUM_SRC),
      .NUM_SG   (NUM_SG),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_i       (cfg_i),
      .time_info_i (time_info),
      .val_req_i   (val_req),
      .prompt_i    (prompt_i),
      .bcast_o     (bcast),
      .credit_i    (credit_i),
      .ne_i        (ne_i),
      .horizon_o   (horizon),
      .slot_o      (slot_info),
      .slot_start_i(slot_start_i),
      .slot_done_i (slot_done_i),
      .glb_evt_o   (glb_evt)
  );

  mel_vt_props #(
      .NUM_SRC  (NUM_SRC),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .bcast_i         (bcast),
      .credit_i        (credit_i),
      .ne_i            (ne_i),
      .horizon_i       (horizon),
      .time_info_i     (time_info),
      .slot_i          (slot_info),
      .slot_start_i    (slot_start_i),
      .slot_done_i     (slot_done_i),
      .alloc_valid_i   (dut.do_alloc || dut.run_new_slot),
      .alloc_run_only_i(dut.run_new_slot),
      .alloc_slot_i    (dut.tail_idx),
      .alloc_kind_i    (dut.alloc.kind),
      .alloc_num_i     (dut.alloc.evt_num),
      .alloc_claim_i   (dut.alloc.claim),
      .alloc_start_i   (dut.alloc.start),
      .alloc_width_i   (dut.alloc.width),
      .run_valid_i     (dut.do_run),
      .run_kind_i      (dut.run_kind),
      .run_first_i     (dut.run_first),
      .run_count_i     (dut.run_count),
      .run_flags_i     (dut.run_flags),
      .used_i          (dut.used_q),
      .head_i          (dut.head_q),
      .tail_i          (dut.tail_q),
      .bcast_ptr_i     (dut.bptr_q),
      .run_only_i      (dut.run_only_q),
      .started_i       (dut.started_q),
      .ne_back_i       (dut.ne_back_q),
      .nonempty_i      (dut.nonempty_q),
      .info_i          (dut.info_q),
      .runs_i          (dut.runs_q),
      .val_pend_i      (dut.val_pend_q),
      .val_lost_pend_i (dut.val_lost_pend_q),
      .val_tag_i       (dut.val_tag_q),
      .val_lost_i      (dut.val_lost_q),
      .val_in_i        (dut.val_in_q),
      .self_count_i    (dut.self_cnt_q),
      .slice_count_i   (dut.slice_cnt_q),
      .credit_count_i  (dut.credit_q),
      .bcast_gap_i     (dut.gap_q),
      .credit_ok_i     (dut.credit_ok_q)
  );

  // Environment state
  cfg_t             cfg_prev_q;
  logic             release_prev_q;
  logic             bank_write;
  logic [      4:0] cmd_gap_q;
  logic [      4:0] val_gap_q;
  logic [      4:0] request_age_q;
  logic [TAG_W-1:0] tag_expected_q;
  logic [      4:0] since_reset_q;

  // A bank changes by a register write, which is a command of its own, or
  // by the copy in the cycle after a release
  assign bank_write = started_q && (cfg_i.bank != cfg_prev_q.bank) && !release_prev_q;

  always_ff @(posedge clk) begin
    cfg_prev_q     <= cfg_i;
    release_prev_q <= rst_n && epoch_ctl.release_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      val_gap_q      <= 5'(VAL_AGE_MAX);
      request_age_q  <= 5'(VAL_AGE_MAX);
      cmd_gap_q      <= 5'(FRAME_CYCLES);
      since_reset_q  <= '0;
      tag_expected_q <= '0;
    end else begin
      if (since_reset_q != '1) begin
        since_reset_q <= since_reset_q + 1'b1;
      end

      if (cmd_epoch_i.switch_valid || cmd_epoch_i.ts_reset || bank_write) begin
        cmd_gap_q <= 5'd1;
      end else if (cmd_gap_q != 5'(FRAME_CYCLES)) begin
        cmd_gap_q <= cmd_gap_q + 1'b1;
      end

      if (cmd_val_i.valid) begin
        val_gap_q      <= 5'd1;
        tag_expected_q <= cmd_val_i.tag + 1'b1;
      end else if (val_gap_q != 5'(VAL_AGE_MAX)) begin
        val_gap_q <= val_gap_q + 1'b1;
      end

      if (dut.val_in_q.valid) begin
        request_age_q <= 5'd1;
      end else if (request_age_q != 5'(VAL_AGE_MAX)) begin
        request_age_q <= request_age_q + 1'b1;
      end
    end
  end

  // Legal inputs
  always_comb begin
    // Nothing moves in reset
    if (!rst_n) begin
      assume (!cmd_epoch_i.switch_valid && !cmd_epoch_i.ts_reset);
      assume (!cmd_val_i.valid && !slot_start_i && !slot_done_i && (credit_i == '0));
    end

    // Configuration: global fields fixed, a bank only written while its
    // index is not live and the shadow is not locked
`ifdef MEL_VT_BANK_SET
    // The horizon checks need concrete banks, since a free latency, window
    // and compensation leave the solver adders it cannot cancel
    assume (cfg_i.glb.comp_gamma == COMP_W'(0) && cfg_i.glb.comp_focal == COMP_W'(6));
    for (int e = 0; e < 2; e++) begin
      assume (cfg_i.bank[e] inside {BANK_LONG, BANK_SHORT, BANK_SELF, BANK_SELF_LATE, BANK_SLICE});
    end
`endif
    for (int e = 0; e < 2; e++) begin
      assume (cfg_i.bank[e].dfe <= DFE_W'(DFE_MAX));
      assume ((cfg_i.bank[e].slice_len >= SLICE_W'(SLICE_MIN)) &&
              (cfg_i.bank[e].slice_len <= SLICE_W'(1024)));
      if (started_q && (time_info.live[e] || epoch_ctl.shadow_lock) && !release_prev_q) begin
        assume (cfg_i.bank[e] == cfg_prev_q.bank[e]);
      end
    end
    if (started_q) begin
      assume (cfg_i.glb == cfg_prev_q.glb);
    end
    if (release_prev_q) begin
      assume (cfg_i.bank[epoch_ctl.release_idx] == cfg_prev_q.bank[!epoch_ctl.release_idx]);
      assume (cfg_i.bank[!epoch_ctl.release_idx] == cfg_prev_q.bank[!epoch_ctl.release_idx]);
    end

    // Epoch commands and register writes share the command line
    if (cmd_epoch_i.switch_valid || cmd_epoch_i.ts_reset || bank_write) begin
      assume (cmd_gap_q == 5'(FRAME_CYCLES));
      assume (!(cmd_epoch_i.switch_valid && cmd_epoch_i.ts_reset));
    end

    // Nothing was seen on the pins before reset ended
    if (since_reset_q < 5'(PROMPT_DELAY)) begin
      assume (prompt_i == '0);
    end

    // VALIDATEs as the decoder reports them
    if (cmd_val_i.valid) begin
      assume (val_gap_q >= 5'(VAL_SPACING));
      assume (cmd_val_i.stamp == time_info.now - tsx_t'(STAMP_AGE));
      assume (cmd_val_i.tag == tag_expected_q + cmd_val_i.lost_cnt);
    end

`ifdef MEL_VT_RUN_BOUND
    // No run collects 65,535 numbers, which would take a million cycles of
    // stalled output. Induction starts from any count and needs this bound.
    assume (!(dut.do_run && !dut.run_new_slot && dut.run_old.valid && dut.run_sum[RUN_CNT_W]));
`endif

    // Credits only for broadcasts a source has taken
    for (int s = 0; s < NUM_SRC; s++) begin
      if (credit_i[s]) begin
        assume (u_props.outstanding_q[s] != '0);
      end
    end

    // Builder handshakes
    if (slot_start_i) begin
      assume (slot_info.valid && !u_props.building_q);
    end
    if (slot_done_i) begin
      assume (u_props.building_q && (u_props.build_age_q != '0));
    end
  end

  // The shorter VALIDATE spacing must stay legal for the table
  a_val_spacing_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (!(dut.val_in_q.valid && dut.val_pend_q)));

  // Request pipeline against the decoder spacing. A VALIDATE reaches the
  // table's request register four cycles after the decoder, and the table
  // takes it and its lost run within four more, because a self-validation
  // can take at most every other decision.
  a_inv_val_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((val_gap_q != '0) && (val_gap_q <= 5'(VAL_AGE_MAX)) && (request_age_q != '0) &&
     (request_age_q <= 5'(VAL_AGE_MAX)) && (u_timebase.add_valid_q == (val_gap_q == 5'd1)) &&
     (u_timebase.sub_valid_q == (val_gap_q == 5'd2)) &&
     (u_timebase.val_req_o.valid == (val_gap_q == 5'd3)) &&
     (dut.val_in_q.valid == (val_gap_q == 5'd4))));

  a_inv_val_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((!dut.val_pend_q || ((request_age_q <= 5'd4) &&
                          (!dut.val_lost_pend_q || (request_age_q <= 5'd2)))) &&
     ((val_gap_q > 5'd4) || (request_age_q > val_gap_q))));

  a_inv_self_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!dut.u_self.v_valid_q || ((dut.u_self.holdoff_q != '0) && !dut.u_self.req_valid_o)));

  // Completeness stages hold the slot at the broadcast pointer
  logic [3:0] stage_valid;
  logic [3:0] stage_at_pointer;

  assign stage_valid = {
    dut.stage_d_q.valid, dut.stage_c_q.valid, dut.stage_b_q.valid, dut.stage_a_q.valid
  };
  assign stage_at_pointer = {
    dut.stage_d_q.slot == dut.bptr_idx,
    dut.stage_c_q.slot == dut.bptr_idx,
    dut.stage_b_q.slot == dut.bptr_idx,
    dut.stage_a_q.slot == dut.bptr_idx
  };

  a_inv_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((stage_valid == '0) || ((stage_valid & ~stage_at_pointer) == '0) &&
     dut.bcast_pending && !dut.run_only_q[dut.bptr_idx]));

  a_inv_bcast_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bcast.valid || (bcast.slot == SLOT_W'(SLOT_BITS'(dut.bptr_idx - 1'b1)))));

  // Broadcasts are four cycles apart, so the ne pipeline holds at most one
  a_inv_ne_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (((dut.ne_wait_q & (dut.ne_wait_q - 1'b1)) == '0) && (!dut.ne_wait_q[0] || (dut.gap_q == 2'd2)) &&
     (!dut.ne_wait_q[1] || (dut.gap_q == 2'd1)) && (!(|dut.ne_wait_q[2:0]) || !bcast.valid)));

  // The property module mirrors the table's ne pipeline
  a_inv_ne_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((u_props.ne_pipe_q == dut.ne_wait_q) &&
     (u_props.ne_slot_pipe_q == dut.ne_slot_q)));

  // VALIDATE tags in the timebase pipeline continue the table's numbers and
  // end where the decoder stands, which the numbers proof needs as an invariant
  logic [TAG_W-1:0] tag_walk;
  logic             tag_walk_ok;

  always_comb begin
    tag_walk    = u_props.tag_after_table;
    tag_walk_ok = 1'b1;
    if (u_timebase.val_req_o.valid) begin
      tag_walk_ok = tag_walk_ok &&
          (TAG_W'(u_timebase.val_req_o.tag - u_timebase.val_req_o.lost_cnt) == tag_walk);
      tag_walk = u_timebase.val_req_o.tag + 1'b1;
    end
    if (u_timebase.sub_valid_q) begin
      tag_walk_ok = tag_walk_ok &&
          (TAG_W'(u_timebase.sub_tag_q - u_timebase.sub_lost_q) == tag_walk);
      tag_walk = u_timebase.sub_tag_q + 1'b1;
    end
    if (u_timebase.add_valid_q) begin
      tag_walk_ok = tag_walk_ok &&
          (TAG_W'(u_timebase.add_tag_q - u_timebase.add_lost_q) == tag_walk);
      tag_walk = u_timebase.add_tag_q + 1'b1;
    end
    tag_walk_ok = tag_walk_ok && (tag_walk == tag_expected_q);
  end

  a_inv_tag_walk :
  assert property (@(posedge clk) disable iff (!rst_n) tag_walk_ok);

  // Reach of the bounded runs
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_ctl.release_valid);

endmodule
