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
    input cmd_rej_t                 rej_i,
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
      self_holdoff: HOLDOFF_W'(0),
      fine_en: 1'b0
  };
  localparam epoch_cfg_t BANK_SHORT = '{
      latency: LAT_W'(0),
      window: WIN_W'(3),
      mode: MODE_VALIDATED,
      lanes_m1: 2'd1,
      dfe: DFE_W'(6),
      slice_len: SLICE_W'(256),
      self_delay: SELF_DELAY_W'(0),
      self_holdoff: HOLDOFF_W'(0),
      fine_en: 1'b0
  };
  localparam epoch_cfg_t BANK_SELF = '{
      latency: LAT_W'(10),
      window: WIN_W'(4),
      mode: MODE_SELF,
      lanes_m1: 2'd0,
      dfe: DFE_W'(2),
      slice_len: SLICE_W'(256),
      self_delay: SELF_DELAY_W'(0),
      self_holdoff: HOLDOFF_W'(0),
      fine_en: 1'b0
  };
  localparam epoch_cfg_t BANK_SELF_LATE = '{
      latency: LAT_W'(2),
      window: WIN_W'(5),
      mode: MODE_SELF,
      lanes_m1: 2'd0,
      dfe: DFE_W'(1),
      slice_len: SLICE_W'(256),
      self_delay: SELF_DELAY_W'(9),
      self_holdoff: HOLDOFF_W'(1),
      fine_en: 1'b0
  };
  localparam epoch_cfg_t BANK_SLICE = '{
      latency: LAT_W'(0),
      window: WIN_W'(0),
      mode: MODE_TRIGGERLESS,
      lanes_m1: 2'd1,
      dfe: DFE_W'(0),
      slice_len: SLICE_W'(SLICE_MIN),
      self_delay: SELF_DELAY_W'(0),
      self_holdoff: HOLDOFF_W'(0),
      fine_en: 1'b0
  };

  localparam int unsigned COMP_GAMMA_SET = 0;
  localparam int unsigned COMP_FOCAL_SET = 6;

  // Largest compensation and latency plus window that the banks allow
  function automatic int unsigned bank_lw(epoch_cfg_t bank);
    return int'(bank.latency) + int'(bank.window);
  endfunction

  function automatic int unsigned max_of(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Every bank of the set runs with FINE_EN set or clear
  function automatic epoch_cfg_t without_fine(epoch_cfg_t bank);
    epoch_cfg_t coarse;
    coarse = bank;
    coarse.fine_en = 1'b0;
    return coarse;
  endfunction

  function automatic tsx_t margin_of(epoch_cfg_t bank);
    return bank.fine_en ? tsx_t'(OFF_MARGIN) : tsx_t'(0);
  endfunction

`ifdef MEL_VT_BANK_SET
  localparam int unsigned COMP_MAX = max_of(COMP_GAMMA_SET, COMP_FOCAL_SET);
  localparam int unsigned LW_MAX = max_of(
      max_of(bank_lw(BANK_LONG), bank_lw(BANK_SHORT)),
      max_of(max_of(bank_lw(BANK_SELF), bank_lw(BANK_SELF_LATE)), bank_lw(BANK_SLICE))
  );
`else
  localparam int unsigned COMP_MAX = 2 ** COMP_W - 1;
  localparam int unsigned LW_MAX = (2 ** LAT_W - 1) + (2 ** WIN_W - 1);
`endif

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
  logic       slot_ready;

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
      .rej_i       (rej_i),
      .prompt_i    (prompt_i),
      .bcast_o     (bcast),
      .credit_i    (credit_i),
      .ne_i        (ne_i),
      .horizon_o   (horizon),
      .slot_o      (slot_info),
      .slot_ready_o(slot_ready),
      .slot_start_i(slot_start_i),
      .slot_done_i (slot_done_i),
      .glb_evt_o   (glb_evt)
  );

  // Checks bound into the table by mel_vt_bind.sv

  // Environment state
  cfg_t             cfg_prev_q;
  logic             release_prev_q;
  logic             bank_write;
  logic [      4:0] cmd_gap_q;
  logic [      4:0] val_gap_q;
  logic [      4:0] request_age_q;
  logic [TAG_W-1:0] tag_expected_q;
  logic [      4:0] since_reset_q;
  logic [      4:0] rej_gap_q;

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
      rej_gap_q      <= 5'(FRAME_CYCLES);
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

      if (rej_i.valid) begin
        rej_gap_q <= 5'd1;
      end else if (rej_gap_q != 5'(FRAME_CYCLES)) begin
        rej_gap_q <= rej_gap_q + 1'b1;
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
      assume (!cmd_val_i.valid && !rej_i.valid && !slot_start_i && !slot_done_i &&
              (credit_i == '0));
    end

    // Configuration: global fields fixed, a bank only written while its
    // index is not live and the shadow is not locked
`ifdef MEL_VT_BANK_SET
    // The horizon checks need concrete banks, since a free latency, window
    // and compensation leave the solver adders it cannot cancel
    assume (cfg_i.glb.comp_gamma == COMP_W'(COMP_GAMMA_SET) &&
            cfg_i.glb.comp_focal == COMP_W'(COMP_FOCAL_SET));
    for (int e = 0; e < 2; e++) begin
      assume (without_fine(cfg_i.bank[e]) inside
              {BANK_LONG, BANK_SHORT, BANK_SELF, BANK_SELF_LATE, BANK_SLICE});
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
      assume (!(bank_write && (cmd_epoch_i.switch_valid || cmd_epoch_i.ts_reset)));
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

    // REJECTs come at most once per command frame, and neither the lookup
    // cycle nor the one before meets a VALIDATE pending or decided, because
    // the tag record takes a decision two cycles late. Any tag may come.
    if (rej_i.valid) begin
      assume (rej_gap_q == 5'(FRAME_CYCLES));
    end
    if (rej_i.valid || dut.u_reject.rej_q.valid) begin
      assume (!dut.val_pend_q);
    end

`ifdef MEL_VT_RUN_BOUND
    // No run collects 65,535 numbers, which would take a million cycles of
    // stalled output. Induction starts from any count and needs this bound.
    assume (!(dut.do_run && !dut.u_slots.run_new_slot && dut.u_slots.run_old.valid &&
              dut.u_slots.run_sum[RUN_CNT_W]));
`endif

    // Credits only for broadcasts a source has taken
    for (int s = 0; s < NUM_SRC; s++) begin
      if (credit_i[s]) begin
        assume (dut.u_vt_props.outstanding_q[s] != '0);
      end
    end

    // Builder handshakes
    if (slot_start_i) begin
      assume (slot_info.valid && !dut.u_vt_props.building_q);
    end
    if (slot_done_i) begin
      assume (dut.u_vt_props.building_q && (dut.u_vt_props.build_age_q != '0));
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

  // A VALIDATE or lost run on its last allowed cycle meets no self-validation
  a_hz_inv_val_decide :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(dut.val_pend_q && (request_age_q == (dut.val_lost_pend_q ? 5'd2 : 5'd4))) ||
     !dut.self_valid));

  a_inv_self_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!dut.u_self.v_valid_q || ((dut.u_self.holdoff_q != '0) && !dut.u_self.req_valid_o)));

  // Completeness stages hold the slot at the broadcast pointer
  logic [3:0] stage_valid;
  logic [3:0] stage_at_pointer;

  assign stage_valid = {
    dut.u_bcast.stage_d_q.valid,
    dut.u_bcast.stage_c_q.valid,
    dut.u_bcast.stage_b_q.valid,
    dut.u_bcast.stage_a_q.valid
  };
  assign stage_at_pointer = {
    dut.u_bcast.stage_d_q.slot == dut.u_bcast.bptr_idx,
    dut.u_bcast.stage_c_q.slot == dut.u_bcast.bptr_idx,
    dut.u_bcast.stage_b_q.slot == dut.u_bcast.bptr_idx,
    dut.u_bcast.stage_a_q.slot == dut.u_bcast.bptr_idx
  };

  a_inv_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((stage_valid == '0) || ((stage_valid & ~stage_at_pointer) == '0) &&
     dut.u_bcast.bcast_pending && !dut.slot_run_only[dut.u_bcast.bptr_idx]));

  a_inv_bcast_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!bcast.valid || (bcast.slot == SLOT_W'(SLOT_BITS'(dut.u_bcast.bptr_idx - 1'b1)))));

  // Broadcasts are four cycles apart, so the ne pipeline holds at most one
  a_inv_ne_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (((dut.u_slots.ne_wait & (dut.u_slots.ne_wait - 1'b1)) == '0) &&
     (!dut.u_slots.ne_wait[0] || (dut.u_bcast.gap_q == 2'd2)) &&
     (!dut.u_slots.ne_wait[1] || (dut.u_bcast.gap_q == 2'd1)) &&
     (!(|dut.u_slots.ne_wait[2:0]) || !bcast.valid)));

  // The property module mirrors the table's ne pipeline
  a_inv_ne_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((dut.u_vt_props.ne_pipe_q == dut.u_slots.ne_wait) &&
     (dut.u_vt_props.ne_slot_pipe_q == dut.u_slots.ne_wait_slot)));

  // VALIDATE tags in the timebase pipeline continue the table's numbers and
  // end where the decoder stands, which the numbers proof needs as an invariant
  logic [TAG_W-1:0] tag_walk;
  logic             tag_walk_ok;

  always_comb begin
    tag_walk    = dut.u_vt_props.tag_after_table;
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

  // Horizon helper invariants
  // The tick reaches the table one cycle after time_info and the horizon
  // tree one cycle per stage after that
  localparam int unsigned TREE_DEPTH = $clog2(NUM_SLOTS + 2) + 1;
  localparam int unsigned COMP_LIMIT = 2 ** COMP_W - 1;
  localparam int unsigned SELF_DELAY_LIMIT = 2 ** SELF_DELAY_W;

  logic tree_time_ok;
  logic in_age_rule;

  assign in_age_rule = dut.u_vt_props.in_range_q && dut.u_vt_props.candidates_in_range;

  always_comb begin
    tree_time_ok = 1'b1;
    for (int d = 0; d < TREE_DEPTH; d++) begin
      tree_time_ok = tree_time_ok && (dut.u_horizon.now_stage[d] == time_info.now - tsx_t'(d + 2));
    end
  end

  a_hz_inv_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((dut.tinfo_q.now == time_info.now - 1'b1) && (!dut.u_vt_props.settled || tree_time_ok)));

  // Each tree stage holds its tick from the cycle it was first loaded, and
  // the table's live bits trail time_info by one cycle
  for (genvar d = 0; d < TREE_DEPTH; d++) begin : g_hz_stage_time
    a_hz_inv_stage_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_vt_props.since_reset_q < 5'(d + 1)) ||
       (dut.u_horizon.now_stage[d] == time_info.now - tsx_t'(d + 2))));
  end

  a_hz_inv_live_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((dut.u_vt_props.since_reset_q == '0) || (dut.tinfo_q.live == dut.u_vt_props.live_prev_q)));

  // Fixed age of a bank as the table forms it, with its VALIDATE margin of
  // 32 ticks and its self-validation margin of 8
  function automatic tsx_t fixed_age_of(epoch_cfg_t bank);
    case (bank.mode)
      MODE_VALIDATED: return tsx_t'(bank.latency) + tsx_t'(bank.window) + tsx_t'(COMP_LIMIT + 32);
      MODE_SELF: return tsx_t'(bank.latency) + tsx_t'(bank.window) + tsx_t'(8);
      default: return '0;
    endcase
  endfunction

  // Cycles since each bank last changed, up to three
  logic [1:0][1:0] bank_age_q;
  logic [1:0]      bank_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_age_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (cfg_i.bank[e] != cfg_prev_q.bank[e]) begin
          bank_age_q[e] <= '0;
        end else if (bank_age_q[e] != 2'd3) begin
          bank_age_q[e] <= bank_age_q[e] + 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_hz_bank
    assign bank_settled[e] = (bank_age_q[e] >= 2'd1) && (dut.u_vt_props.since_reset_q >= 5'd2) &&
        (cfg_i.bank[e] == cfg_prev_q.bank[e]);

    tsx_t bank_lw;
    tsx_t bank_fixed_age;

    assign bank_lw = tsx_t'(cfg_i.bank[e].latency) + tsx_t'(cfg_i.bank[e].window);
    assign bank_fixed_age = fixed_age_of(cfg_i.bank[e]);

    a_hz_inv_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!bank_settled[e] || ((dut.lw_q[e] == bank_lw) && (dut.fixed_age_q[e] == bank_fixed_age))));

    // The constants follow the bank one and two cycles later
    a_hz_inv_bank_lag :
    assert property (@(posedge clk) disable iff (!rst_n)
      (((dut.u_vt_props.since_reset_q == '0) ||
        ((dut.lw_q[e] == tsx_t'(cfg_prev_q.bank[e].latency) + tsx_t'(cfg_prev_q.bank[e].window)) &&
         (dut.dfe_m_q[e] == tsx_t'(cfg_prev_q.bank[e].dfe) + tsx_t'(M_IN) +
                            margin_of(cfg_prev_q.bank[e])) &&
         (dut.u_self.delay_adj_q[e] == tsx_t'(cfg_prev_q.bank[e].self_delay) - tsx_t'(3)) &&
         (dut.g_slicer[e].u_slicer.dfe_m_q == tsx_t'(cfg_prev_q.bank[e].dfe) + tsx_t'(M_IN) +
                                              margin_of(cfg_prev_q.bank[e])) &&
         (dut.g_slicer[e].u_slicer.margin_q == margin_of(cfg_prev_q.bank[e])) &&
         (dut.g_slicer[e].u_slicer.len_m1_q == tsx_t'(cfg_prev_q.bank[e].slice_len) - tsx_t'(1)))) &&
       ((dut.u_vt_props.since_reset_q < 5'd2) || (bank_age_q[e] == '0) ||
        (dut.fixed_age_q[e] == fixed_age_of(cfg_prev_q.bank[e])))));

    // A live bank has not changed since reset or for one cycle, and one that
    // comes live is not written in that cycle. A timestamp reset taken in the
    // release cycle brings the released bank live one cycle after its copy.
    a_hz_inv_bank_age :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_vt_props.since_reset_q == '0) ||
       ((!(time_info.live[e] && !dut.tinfo_q.live[e]) ||
         (cfg_i.bank[e] == cfg_prev_q.bank[e])) &&
        (!dut.live_now[e] ||
         (3'(bank_age_q[e]) + 3'd2 >= ((dut.u_vt_props.since_reset_q >= 5'd3) ? 3'd3 :
                                       3'(dut.u_vt_props.since_reset_q)))))));

    a_hz_inv_bank_live :
    assert property (@(posedge clk) disable iff (!rst_n) (!dut.horizon_live[e] || bank_settled[e]));
  end

  // Reset settling of the table and the drain of an old epoch (states 2 and
  // 3 of the reconfiguration unit). A handover that started after reset is
  // younger than the reset, and the old index stays live through the drain,
  // so its horizon is valid once the drain has run a few cycles. The drain
  // is counted in cycles, which saturate, because the tick difference wraps
  // in a drain that the age rule does not bound.
  localparam int unsigned DRAIN_VALID = 8;
  localparam int unsigned DRAIN_COUNT_W = 12;

  logic [              4:0] since_reset;
  logic [DRAIN_COUNT_W-1:0] drain_cycles_q;
  logic                     handing_over;
  logic                     draining;

  assign since_reset  = dut.u_vt_props.since_reset_q;
  assign draining     = (u_reconfig.state_q == 2'd3);
  assign handing_over = draining || (u_reconfig.state_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_cycles_q <= '0;
    end else if (u_reconfig.toggle_q) begin
      drain_cycles_q <= DRAIN_COUNT_W'(1);
    end else if (handing_over && (drain_cycles_q != '1)) begin
      drain_cycles_q <= drain_cycles_q + 1'b1;
    end
  end

  // The last old tick turns far only after the drain count has saturated,
  // since it is cleared at the toggle and needs 2^16 ticks
  a_hz_inv_last_far_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(handing_over && u_reconfig.last_far_q) || (drain_cycles_q == '1)));

  a_hz_inv_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((since_reset <= 5'd12) &&
     (dut.settle_q == {since_reset >= 5'd3, since_reset >= 5'd2, since_reset >= 5'd1})));

  a_hz_inv_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!handing_over ||
     ((drain_cycles_q != '0) &&
      ((drain_cycles_q == '1) ||
       (time_info.now - u_reconfig.last_old_q == tsx_t'(drain_cycles_q))) &&
      ((since_reset == 5'd12) || (drain_cycles_q <= DRAIN_COUNT_W'(since_reset))) &&
      (u_reconfig.fe_span_q >= (DFE_W + 1)'(M_IN)) &&
      (!draining ||
       (u_reconfig.fe_due_q == u_reconfig.last_old_q + tsx_t'(u_reconfig.fe_span_q))) &&
      (!u_reconfig.fe_done_q || (drain_cycles_q >= DRAIN_COUNT_W'(u_reconfig.fe_span_q))) &&
      (!(draining && (since_reset == 5'd12) && (drain_cycles_q >= DRAIN_COUNT_W'(DRAIN_VALID))) ||
       horizon.valid[u_reconfig.old_idx_q]))));

  // Cycles the horizon of each index has been live without a break, which
  // the tree's live bits follow
  logic [1:0][2:0] live_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_run_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (!dut.horizon_live[e]) begin
          live_run_q[e] <= '0;
        end else if (live_run_q[e] != 3'd7) begin
          live_run_q[e] <= live_run_q[e] + 1'b1;
        end
      end
    end
  end

  // The first tree stage holds the table's live bits of the previous cycle,
  // less an index that came live in that cycle
  logic [1:0] tinfo_live_prev_q;
  logic [1:0] tinfo_live_prev2_q;

  always_ff @(posedge clk) begin
    tinfo_live_prev_q  <= dut.tinfo_q.live;
    tinfo_live_prev2_q <= tinfo_live_prev_q;
  end

  a_hz_inv_live_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((since_reset < 5'd4) ||
     (dut.u_horizon.live_stage[0] ==
      (dut.tinfo_q.live & tinfo_live_prev_q & tinfo_live_prev2_q))));

  // An index that comes live again starts its horizon pipeline empty. Stage
  // d first holds a live sample d + 3 cycles after time_info shows the index
  // live, and the output one cycle after the last stage.
  localparam int unsigned RESTART_SAT = 15;

  logic [1:0][3:0] since_restart_q;
  logic [1:0][3:0] since_restart;
  tsx_t [1:0]      rise_margin_q;

  for (genvar e = 0; e < 2; e++) begin : g_hz_restart_count
    assign since_restart[e] = dut.coming_live[e] ? 4'd0 : since_restart_q[e];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_restart_q <= {2{4'(RESTART_SAT)}};
      rise_margin_q   <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (dut.coming_live[e]) begin
          rise_margin_q[e] <= margin_of(cfg_i.bank[e]);
        end
        since_restart_q[e] <= (since_restart[e] == 4'(RESTART_SAT)) ? 4'(RESTART_SAT) :
                                                                        since_restart[e] + 1'b1;
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_hz_restart
    logic [TREE_DEPTH:0] stage_empty;

    always_comb begin
      for (int d = 0; d < TREE_DEPTH; d++) begin
        stage_empty[d] = (since_restart[e] == '0) || (since_restart[e] > 4'(d + 2)) ||
            !dut.u_horizon.live_stage[d][e];
      end
      stage_empty[TREE_DEPTH] = (since_restart[e] == '0) ||
          (since_restart[e] > 4'(TREE_DEPTH + 2)) || !horizon.valid[e];
    end

    a_hz_inv_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((since_restart_q[e] != '0) && (&stage_empty) &&
       ((rise_margin_q[e] == '0) || (rise_margin_q[e] == tsx_t'(OFF_MARGIN))) &&
       (!(dut.u_vt_props.since_reset_q >= 5'd2) ||
        (dut.newly_live[e] == (since_restart_q[e] == 4'd1)))));

    // The props take the first tick, m before X, when time_info shows the
    // index live, which is one cycle before the table's switch
    a_hz_inv_restart_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!((since_restart[e] != '0) && (since_restart[e] <= 4'd8) &&
         (dut.u_vt_props.since_reset_q >= 5'(since_restart[e]) + 5'd4)) ||
       (dut.u_vt_props.young_q[e] &&
        (dut.u_vt_props.first_tick_q[e] ==
         time_info.now - tsx_t'(since_restart[e]) - rise_margin_q[e]) &&
        ((since_restart[e] != 4'd1) ||
         (rise_margin_q[e] == margin_of(cfg_prev_q.bank[e]))))));
  end

  for (genvar e = 0; e < 2; e++) begin : g_hz_table_rise
    a_hz_inv_table_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(dut.tinfo_q.live[e] && !tinfo_live_prev_q[e] && (since_reset >= 5'd2)) ||
       (dut.epoch_switch && (dut.tinfo_q.cur_idx == 1'(e)))) &&
      (!(dut.epoch_switch && (dut.tinfo_q.cur_idx == 1'(e)) && (since_reset >= 5'd2)) ||
       (dut.tinfo_q.live[e] && !tinfo_live_prev_q[e])));
  end

  for (genvar e = 0; e < 2; e++) begin : g_hz_live_run
    logic [TREE_DEPTH:0] run_live;

    always_comb begin
      for (int d = 0; d < TREE_DEPTH; d++) begin
        run_live[d] = (live_run_q[e] < 3'(d + 1)) || dut.u_horizon.live_stage[d][e];
      end
      run_live[TREE_DEPTH] = (live_run_q[e] < 3'(TREE_DEPTH + 1)) || horizon.valid[e];
    end

    a_hz_inv_live_run :
    assert property (@(posedge clk) disable iff (!rst_n) (&run_live));
  end

  // The old index stays live through the handover, so its run is at least as
  // long as the handover, or as the time since the horizon settled
  logic [2:0] old_run_floor;

  always_comb begin
    old_run_floor = 3'd7;
    if (drain_cycles_q < DRAIN_COUNT_W'(old_run_floor)) begin
      old_run_floor = 3'(drain_cycles_q);
    end
    if (since_reset - 5'd3 < 5'(old_run_floor)) begin
      old_run_floor = 3'(since_reset - 5'd3);
    end
  end

  a_hz_inv_old_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(handing_over && (since_reset >= 5'd3)) ||
     (dut.horizon_live[u_reconfig.old_idx_q] &&
      (live_run_q[u_reconfig.old_idx_q] >= old_run_floor))));

  // The table sees a toggle as an epoch switch two cycles later, one cycle
  // after time_info shows the new index
  a_hz_inv_switch_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((since_reset == '0) ||
     ((dut.epoch_switch == (draining && (drain_cycles_q == DRAIN_COUNT_W'(2)))) &&
      ((time_info.cur_idx != dut.tinfo_q.cur_idx) == (u_reconfig.state_q == 2'd2)) &&
      ((u_reconfig.state_q != 2'd2) ||
       ((drain_cycles_q == DRAIN_COUNT_W'(1)) && !dut.tinfo_q.live[time_info.cur_idx])) &&
      (!draining || (drain_cycles_q >= DRAIN_COUNT_W'(2))))));

  // No release, nor the bank copy after it, before the drain has run. The
  // release decision then steps through two registers in the drain.
  a_hz_inv_release_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    (((since_reset == 5'd12) ||
      (!u_reconfig.release_due_q && !u_reconfig.release_tick_q && !u_reconfig.release_q &&
       !release_prev_q)) &&
     (!u_reconfig.release_due_q ||
      (draining && u_reconfig.fe_done_q && !u_reconfig.release_tick_q && !u_reconfig.release_q)) &&
     (!u_reconfig.release_tick_q ||
      (draining && u_reconfig.fe_done_q && !u_reconfig.release_q)) &&
     (!u_reconfig.release_q || (draining && u_reconfig.fe_done_q))));

  // The bank copy comes in the cycle after the release, when the
  // reconfiguration unit is idle again or holds a request that it took in
  // the release cycle
  a_hz_inv_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((cmd_gap_q != '0) && (cmd_gap_q <= 5'(FRAME_CYCLES)) &&
     (!release_prev_q || ((u_reconfig.state_q == 2'd0) && !u_reconfig.toggle_q) ||
      (u_reconfig.state_q == 2'd1))));

  // An old slicer with slices left keeps the drain within the age rule,
  // because its next start lies between the age limit and the last old tick
  // plus the old epoch's margin
  for (genvar e = 0; e < 2; e++) begin : g_hz_limit
    a_hz_inv_old_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(draining && !dut.epoch_switch && (u_reconfig.old_idx_q == 1'(e))) ||
       (dut.g_slicer[e].u_slicer.limit_valid_q &&
        (dut.g_slicer[e].u_slicer.limit_q ==
         u_reconfig.last_old_q + dut.g_slicer[e].u_slicer.margin_q) &&
        (!(in_age_rule && dut.slice_next_valid[e]) ||
         (tsx_t'(time_info.now - u_reconfig.last_old_q) <= tsx_t'(2 ** 15 + 2 + OFF_MARGIN))))));
  end

  // Epoch state of the reconfiguration unit against the live indexes. Its
  // states encode as 0 (idle), 1 (pending), 2 (span) and 3 (drain).
  logic [1:0] reconfig_state;
  logic       cur_idx;
  logic       other_live;

  assign reconfig_state = u_reconfig.state_q;
  assign cur_idx = time_info.cur_idx;
  assign other_live = time_info.live[!cur_idx];

  a_hz_inv_epochs :
  assert property (@(posedge clk) disable iff (!rst_n)
    (time_info.live[cur_idx] &&
     ((reconfig_state == 2'd0) ? !other_live && !u_reconfig.toggle_q :
      (reconfig_state == 2'd1) ? !other_live :
      (other_live && (u_reconfig.old_idx_q == !cur_idx) && !u_reconfig.toggle_q)) &&
     (!u_reconfig.ts_reset_q || u_reconfig.toggle_q) &&
     (!u_reconfig.release_q || (reconfig_state == 2'd3))));

  // VALIDATE times along the request pipeline, as ages behind time_info
  function automatic logic age_between(tsx_t t, int unsigned low, int unsigned high);
    tsx_t age;
    age = time_info.now - t;
    return (age >= tsx_t'(low)) && (age <= tsx_t'(high));
  endfunction

  logic [3:0] val_time_ok;

  assign val_time_ok[0] = !u_timebase.add_valid_q || age_between(u_timebase.add_sum_q, 7, 22);
  assign val_time_ok[1] = !u_timebase.sub_valid_q || age_between(
      u_timebase.sub_v_q, 8, 23 + COMP_MAX
  );
  assign val_time_ok[2] = !val_req.valid || age_between(val_req.v, 9, 24 + COMP_MAX);
  assign val_time_ok[3] = !dut.val_in_q.valid || age_between(dut.val_in_q.v, 10, 25 + COMP_MAX);

  a_hz_inv_val_times :
  assert property (@(posedge clk) disable iff (!rst_n) (&val_time_ok));

  for (genvar e = 0; e < 2; e++) begin : g_hz_starts
    // The window start of a pending VALIDATE was formed with the latency and
    // window of its capture cycle, which may differ from the bank it is
    // allocated under when the index came live in between. Its age is
    // therefore bounded with the largest latency and window of any bank.
    a_hz_inv_val_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!dut.val_pend_q ||
       (age_between(dut.val_start_q[e], 11, 29 + COMP_MAX + LW_MAX) &&
        (tsx_t'(time_info.now - dut.val_start_q[e]) <=
         tsx_t'(25 + COMP_MAX + LW_MAX) + tsx_t'(request_age_q)))));

    a_hz_inv_lw_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.lw_q[e] <= tsx_t'(LW_MAX)) && (u_timebase.add_comp_q <= COMP_W'(COMP_MAX)) &&
       ((dut.u_vt_props.since_reset_q == '0) ||
        (dut.fixed_age_q[e] <= tsx_t'(LW_MAX + COMP_LIMIT + 32)))));

    a_hz_inv_self_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(dut.self_valid && dut.mode_self[e]) ||
       (tsx_t'(dut.self_start[e] + dut.lw_q[e] + tsx_t'(6) - time_info.now) <
        tsx_t'(SELF_DELAY_LIMIT))));

    a_hz_inv_alloc :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(dut.do_alloc && dut.alloc.win.claim[e] && (dut.alloc.kind != KIND_SLICE)) ||
       !tsx_before(
        dut.alloc.win.start[e], dut.tinfo_q.now - dut.fixed_age_q[e]
    )));
  end

  // A slice is offered only by an enabled slicer that is waiting to issue it.
  // Once the age rule is broken, the horizon can read an old slice start as
  // lying in the future and let the release come before the last slice.
  // The slicer's steps encode as 0 (STEP_READY), 1 (STEP_LOAD) up to 4
  // (STEP_DUE), and the frontend does not take an enum constant by
  // hierarchical name.
  localparam logic [2:0] SLICER_READY = 3'd0;
  localparam logic [2:0] SLICER_LOAD = 3'd1;
  localparam logic [2:0] SLICER_END = 3'd2;
  localparam logic [2:0] SLICER_CLAMP = 3'd3;
  localparam logic [2:0] SLICER_LAST = 3'd4;

  for (genvar e = 0; e < 2; e++) begin : g_hz_slicer
    a_hz_inv_slicer :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.g_slicer[e].u_slicer.step_q <= SLICER_LAST) &&
       ((dut.g_slicer[e].u_slicer.step_q == SLICER_LOAD) == (dut.u_vt_props.since_reset_q == '0)) &&
       (!dut.g_slicer[e].u_slicer.final_q || dut.g_slicer[e].u_slicer.limit_valid_q) &&
       (!(dut.epoch_switch && (dut.tinfo_q.cur_idx == 1'(e))) || !dut.g_slicer[e].u_slicer.ready_q) &&
       (!dut.g_slicer[e].u_slicer.ready_q ||
        ((dut.g_slicer[e].u_slicer.step_q == SLICER_READY) &&
         (dut.slice_next_valid[e] || !in_age_rule)))));

    // Only an enabled slicer holds a real slice, and a new epoch's slicer
    // holds a stale one in the cycle of the switch. A slicer that fell more
    // than 2^15 ticks behind breaks the age rule, and its start may then read
    // as lying in the future.
    logic slicer_live;

    assign slicer_live = in_age_rule && dut.slice_next_valid[e] &&
        !(dut.epoch_switch && (dut.tinfo_q.cur_idx == 1'(e)));

    a_hz_inv_slice_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.g_slicer[e].u_slicer.step_q == SLICER_LOAD) ||
       ((dut.g_slicer[e].u_slicer.dfe_m_q >= tsx_t'(M_IN)) &&
        (dut.g_slicer[e].u_slicer.dfe_m_q <= tsx_t'(M_IN + DFE_MAX + OFF_MARGIN)) &&
        (dut.g_slicer[e].u_slicer.len_m1_q < tsx_t'(2 ** WIN_W)) &&
        (!(slicer_live && (dut.g_slicer[e].u_slicer.step_q == SLICER_READY)) ||
         ((tsx_t'(dut.g_slicer[e].u_slicer.end_q - dut.g_slicer[e].u_slicer.start_q) <=
           dut.g_slicer[e].u_slicer.len_m1_q) &&
          (dut.g_slicer[e].u_slicer.final_q ==
           (dut.g_slicer[e].u_slicer.limit_valid_q &&
            (dut.g_slicer[e].u_slicer.end_q == dut.g_slicer[e].u_slicer.limit_q))) &&
          (dut.g_slicer[e].u_slicer.due_q ==
           dut.g_slicer[e].u_slicer.end_q + dut.g_slicer[e].u_slicer.dfe_m_q) &&
          (!dut.g_slicer[e].u_slicer.limit_valid_q ||
           !tsx_before(
        dut.g_slicer[e].u_slicer.limit_q, dut.g_slicer[e].u_slicer.end_q
    )) && (!dut.g_slicer[e].u_slicer.ready_q || !tsx_before(
        dut.tinfo_q.now - 1'b1, dut.g_slicer[e].u_slicer.due_q
    )))))));

    // The settle steps after a take or a switch, as the slicer walks them
    a_hz_inv_slice_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!slicer_live ||
       (((dut.g_slicer[e].u_slicer.step_q != SLICER_END) &&
         (dut.g_slicer[e].u_slicer.step_q != SLICER_CLAMP)) ||
        !dut.g_slicer[e].u_slicer.final_q) &&
       ((dut.g_slicer[e].u_slicer.step_q != SLICER_CLAMP) ||
        (dut.g_slicer[e].u_slicer.end_q ==
         dut.g_slicer[e].u_slicer.start_q + dut.g_slicer[e].u_slicer.len_m1_q)) &&
       ((dut.g_slicer[e].u_slicer.step_q != SLICER_LAST) ||
        ((tsx_t'(dut.g_slicer[e].u_slicer.end_q - dut.g_slicer[e].u_slicer.start_q) <=
          dut.g_slicer[e].u_slicer.len_m1_q) &&
         (dut.g_slicer[e].u_slicer.final_q ==
          (dut.g_slicer[e].u_slicer.limit_valid_q &&
           (dut.g_slicer[e].u_slicer.end_q == dut.g_slicer[e].u_slicer.limit_q))) &&
         (!dut.g_slicer[e].u_slicer.limit_valid_q ||
          !tsx_before(dut.g_slicer[e].u_slicer.limit_q, dut.g_slicer[e].u_slicer.end_q))))));

    // A slicer with a limit and slices left is the old index of the
    // handover in progress, since the release waits for its last slice
    a_hz_inv_old_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(slicer_live && dut.g_slicer[e].u_slicer.limit_valid_q) ||
       (draining && (u_reconfig.old_idx_q == 1'(e)))));

    // The last old tick turns far only long after the old slicer is done,
    // because the slicer's next start lies before it
    a_hz_inv_last_far :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(draining && u_reconfig.last_far_q && (u_reconfig.old_idx_q == 1'(e)) && in_age_rule) ||
       !dut.slice_next_valid[e]));

    a_hz_inv_release_done :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!((u_reconfig.release_due_q || u_reconfig.release_tick_q || u_reconfig.release_q) &&
         (u_reconfig.old_idx_q == 1'(e)) && in_age_rule) ||
       !dut.slice_next_valid[e]));

    a_hz_inv_cur_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.cur_prev_q != 1'(e)) ||
       !dut.g_slicer[e].u_slicer.limit_valid_q));

    // The horizon never passes the next slice of an enabled slicer, which
    // holds an old epoch until its last slice has been issued
    a_hz_inv_slice_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(slicer_live && dut.u_vt_props.settled && horizon.valid[e]) ||
       (tsx_t'(dut.g_slicer[e].u_slicer.start_q - horizon.time_x[e]) < tsx_t'(2 ** 16))));

    // Every candidate lies inside the age rule, so the horizon does too, and
    // it trails the tick by the depth of the tree at least
    a_hz_inv_horizon_age :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(dut.u_vt_props.settled && dut.u_vt_props.in_range_q && horizon.valid[e]) ||
       ((tsx_t'(time_info.now - horizon.time_x[e]) >= tsx_t'(TREE_DEPTH + 2)) &&
        (tsx_t'(time_info.now - horizon.time_x[e]) <= tsx_t'(2 ** 15 + 16)))));

    a_hz_inv_slice_start :
    assert property (@(posedge clk) disable iff (!rst_n) (!slicer_live || (tsx_before(
        dut.g_slicer[e].u_slicer.start_q, dut.tinfo_q.now
    ) && (!dut.g_slicer[e].u_slicer.limit_valid_q ||
          (tsx_t'(dut.g_slicer[e].u_slicer.limit_q - dut.g_slicer[e].u_slicer.start_q) <
           tsx_t'(2 ** 15 + OFF_MARGIN))))));
  end

  // An index comes live only by the toggle that makes it current, which the
  // table sees as an epoch switch one cycle later
  for (genvar e = 0; e < 2; e++) begin : g_hz_live_rise
    a_hz_inv_live_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(time_info.live[e] && !dut.tinfo_q.live[e] && (dut.u_vt_props.since_reset_q != '0)) ||
       ((time_info.cur_idx == 1'(e)) && (dut.tinfo_q.cur_idx != 1'(e)) &&
        (dut.cur_prev_q == dut.tinfo_q.cur_idx))));
  end

  a_hz_inv_self_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!dut.u_self.v_valid_q ||
     (tsx_t'(dut.u_self.v_q + tsx_t'(5) - time_info.now) < tsx_t'(SELF_DELAY_LIMIT))));

  // Horizon tree
  // The tree keeps, level by level, the largest age among the candidates of
  // one cycle. Level k holds a sample taken k + 1 cycles ago, and the output
  // register (level OUT_LEVEL here) one taken TREE_DEPTH + 1 cycles ago. The
  // checks below state that every sample still covers each slot that waits
  // for its ne vector, and that no sample is more than one tick younger than
  // the one behind it, which is what makes the horizon monotone. A slot taken
  // after a sample is covered through the fixed-age or the slice leaf, so
  // those checks need the bank, and with it the fixed age, to be unchanged
  // since the sample. We track that with the cycles since the horizon of the
  // index last came live.
  localparam int unsigned TREE_LEVELS = TREE_DEPTH - 1;
  localparam int unsigned TREE_LEAVES = 2 ** TREE_LEVELS;
  localparam int unsigned OUT_LEVEL = TREE_LEVELS + 1;
  localparam int unsigned AGE_W = TSX_W - 1;
  localparam int unsigned RISE_SAT = 7;

  typedef logic [AGE_W-1:0] age_t;

  // Age that a far window start takes in the tree
  localparam tsx_t FAR_AGE_KEY = tsx_t'(age_t'('1));

  function automatic age_t age_of(tsx_t now, tsx_t start);
    tsx_t diff;
    diff = now - start;
    return diff[TSX_W-1] ? '0 : diff[AGE_W-1:0];
  endfunction

  logic [1:0][2:0] rise_age_q;
  logic [1:0][2:0] rise_age;

  for (genvar e = 0; e < 2; e++) begin : g_hz_rise
    assign rise_age[e] = (dut.horizon_live[e] && !dut.u_horizon.live_stage[0][e]) ? 3'd0 :
                                                                                  rise_age_q[e];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_age_q <= {2{3'(RISE_SAT)}};
    end else begin
      for (int e = 0; e < 2; e++) begin
        rise_age_q[e] <= (rise_age[e] == 3'(RISE_SAT)) ? 3'(RISE_SAT) : rise_age[e] + 1'b1;
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_hz_tree
    localparam int unsigned SLICE_LEAF = NUM_SLOTS;
    localparam int unsigned FIXED_LEAF = NUM_SLOTS + 1;

    tsx_t [OUT_LEVEL:0][TREE_LEAVES-1:0] node_age;
    tsx_t [  OUT_LEVEL:0]                fixed_node;
    tsx_t [  OUT_LEVEL:0]                spare_node;
    tsx_t [  OUT_LEVEL:0]                level_now;
    logic [  OUT_LEVEL:0]                level_live;
    logic [  OUT_LEVEL:0]                level_kept;
    tsx_t [NUM_SLOTS+1:0]                leaf_age;
    logic                                age_rule;
    tsx_t                                now_out;
    tsx_t                                fixed_age;

    function automatic tsx_t max_age(tsx_t a, tsx_t b);
      return (a > b) ? a : b;
    endfunction

    assign age_rule  = in_age_rule;
    assign now_out   = dut.u_horizon.now_stage[TREE_LEVELS] - 1'b1;
    assign fixed_age = tsx_t'(dut.fixed_age_q[e][AGE_W-1:0]);

    // Node ages of each level, with the output as the one node of a level
    // of its own. Nodes past the width of a level are never driven.
    always_comb begin
      node_age = '0;
      for (int k = 0; k <= TREE_LEVELS; k++) begin
        for (int n = 0; n < TREE_LEAVES; n++) begin
          if (n < (TREE_LEAVES >> k)) begin
            node_age[k][n] = tsx_t'(dut.u_horizon.tree_q[e][k][n]);
          end
        end
        level_now[k]  = dut.u_horizon.now_stage[k];
        level_live[k] = dut.u_horizon.live_stage[k][e];
      end
      node_age[OUT_LEVEL][0] = now_out - horizon.time_x[e];
      level_now[OUT_LEVEL]   = now_out;
      level_live[OUT_LEVEL]  = horizon.valid[e];
      for (int k = 0; k <= OUT_LEVEL; k++) begin
        fixed_node[k] = node_age[k][FIXED_LEAF>>k];
        spare_node[k] = max_age(fixed_node[k], node_age[k][SLICE_LEAF>>k]);
        // The sample was taken live, and the index has not come live again since
        level_kept[k] = level_live[k] && (rise_age[e] >= 3'(k + 1));
      end
    end

    // Ages the leaves take in the next cycle
    always_comb begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (!dut.hz_valid[i][e]) begin
          leaf_age[i] = '0;
        end else if (dut.slot_far_q[i][e]) begin
          leaf_age[i] = FAR_AGE_KEY;
        end else begin
          leaf_age[i] = tsx_t'(age_of(dut.tinfo_q.now, dut.hz_start[i][e]));
        end
      end
      leaf_age[SLICE_LEAF] = dut.slice_next_valid[e] ?
          tsx_t'(age_of(dut.tinfo_q.now, dut.slice_next_start[e])) : '0;
      leaf_age[FIXED_LEAF] = fixed_age;
    end

    for (genvar k = 0; k <= OUT_LEVEL; k++) begin : g_level
      localparam int unsigned NODES = (k <= TREE_LEVELS) ? (TREE_LEAVES >> k) : 1;

      // Inside the age rule no candidate was ever 2^15 ticks old. The fixed
      // age leaves reset at the oldest age, which takes k + 2 cycles to pass.
      for (genvar n = 0; n < NODES; n++) begin : g_node
        a_hz_inv_level_bound :
        assert property (@(posedge clk) disable iff (!rst_n)
          (!(age_rule && (dut.u_vt_props.since_reset_q >= 5'((k < OUT_LEVEL) ? k + 2 : k + 3))) ||
           (node_age[k][n] < tsx_t'(2 ** 15))));
      end

      a_hz_inv_level_reset :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!level_live[k] || (dut.u_vt_props.since_reset_q >= 5'(k + 4))));

      // Every waiting slot is covered by every sample taken since it came,
      // in its own node or, if it came later, in the node of the fixed age or
      // of the slice it was taken from
      for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot
        a_hz_inv_level_slot :
        assert property (@(posedge clk) disable iff (!rst_n)
          (!(age_rule && dut.hz_valid[i][e] && ((k == 0) || level_kept[k])) ||
           (tsx_t'(age_of(level_now[k], dut.hz_start[i][e])) <=
            max_age(node_age[k][i>>k], spare_node[k]))));
      end

      // The switch moves a new epoch's start back by its margin, after a
      // sample of the stale start that the tree never takes as live
      a_hz_inv_level_slice :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!(age_rule && dut.slice_next_valid[e] &&
           !(dut.epoch_switch && (dut.tinfo_q.cur_idx == 1'(e))) &&
           !((k == 0) && (since_restart[e] == 4'd2)) &&
           ((k == 0) || level_kept[k])) ||
         (tsx_t'(age_of(level_now[k], dut.slice_next_start[e])) <= node_age[k][SLICE_LEAF>>k])));
    end

    for (genvar k = 0; k <= TREE_LEVELS; k++) begin : g_fixed
      a_hz_inv_level_fixed :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!(level_kept[k] && dut.horizon_live[e]) || (fixed_node[k] >= fixed_age)));

      // A node is at most one tick younger than its parent a cycle later,
      // or than the nodes that cover slots taken in between
      for (genvar n = 0; n < (TREE_LEAVES >> k); n++) begin : g_node
        a_hz_inv_level_step :
        assert property (@(posedge clk) disable iff (!rst_n)
          (!(age_rule && level_live[k] && level_live[k+1]) ||
           (node_age[k][n] <= max_age(node_age[k+1][n>>1], spare_node[k+1]) + 1'b1)));
      end
    end

    for (genvar n = 0; n < NUM_SLOTS + 2; n++) begin : g_leaf
      a_hz_inv_leaf_step :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!(age_rule && dut.horizon_live[e] && level_live[0]) ||
         (leaf_age[n] <= max_age(node_age[0][n], spare_node[0]) + 1'b1)));
    end

    // The output is far exactly when the root it was taken from held the
    // far age, and no candidate is far inside the age rule, since a window
    // start turns far only at twice the rule's age limit
    a_hz_inv_out_far :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_vt_props.since_reset_q < 5'd6) ||
       (horizon.far_past[e] == (horizon.valid[e] && (node_age[OUT_LEVEL][0] == FAR_AGE_KEY)))));

    for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_far_clear
      a_hz_inv_far_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
        (!(age_rule && dut.hz_valid[i][e]) || !dut.slot_far_q[i][e]));
    end

    a_hz_inv_out_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_vt_props.since_reset_q < 5'd6) ||
       (node_age[OUT_LEVEL][0] < tsx_t'(2 ** AGE_W))));

    a_hz_inv_out_prev :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_vt_props.since_reset_q < 5'd7) ||
       ((tsx_t'(now_out - dut.u_vt_props.horizon_prev_q.time_x[e]) != '0) &&
        (tsx_t'(now_out - dut.u_vt_props.horizon_prev_q.time_x[e]) <= tsx_t'(2 ** AGE_W)))));

    a_hz_inv_out_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(age_rule && horizon.valid[e] && dut.u_vt_props.horizon_prev_q.valid[e] &&
         (dut.u_vt_props.since_reset_q >= 5'd7)) ||
       (node_age[OUT_LEVEL][0] <= tsx_t'(now_out - dut.u_vt_props.horizon_prev_q.time_x[e]))));

    // A rise of the horizon's live bit after reset belongs to the latest
    // restart of the index, two cycles after time_info showed it live, and
    // the index stays live for a while, since a release needs a long drain
    a_hz_inv_restart_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!((rise_age[e] <= 3'd6) && (dut.u_vt_props.since_reset_q >= 5'(rise_age[e]) + 5'd6)) ||
       (dut.horizon_live[e] && (since_restart[e] == 4'(rise_age[e]) + 4'd2))));

    // While live, the run since the last rise is the live run
    a_hz_inv_rise_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((rise_age_q[e] != '0) &&
       (!dut.horizon_live[e] || (dut.u_vt_props.since_reset_q == '0) ||
        (live_run_q[e] == rise_age[e]))));

    // A new lifetime starts with the switch that restarts the slicer
    a_hz_inv_slice_fresh :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!(age_rule && dut.slice_next_valid[e] && (rise_age[e] <= 3'd4) &&
         (since_restart[e] == 4'(rise_age[e]) + 4'd2) &&
         (dut.u_vt_props.since_reset_q >= 5'(rise_age[e]) + 5'd6)) ||
       !tsx_before(dut.g_slicer[e].u_slicer.start_q,
                   dut.tinfo_q.now - tsx_t'(rise_age[e]) - 1'b1 - rise_margin_q[e])));

    // Shortly after the index came live again the props take its first tick
    // as the horizon, so a sample of the previous lifetime does no harm. The
    // rise that ends the reset settling is not a new lifetime.
    a_hz_inv_first_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!((since_restart[e] == 4'(rise_age[e]) + 4'd2) && (rise_age[e] <= 3'd4) &&
         (dut.u_vt_props.since_reset_q >= 5'(rise_age[e]) + 5'd6)) ||
       (dut.u_vt_props.young_q[e] &&
        (dut.u_vt_props.first_tick_q[e] ==
         time_info.now - tsx_t'(rise_age[e]) - tsx_t'(2) - rise_margin_q[e]))));
  end

  // In the cycle after reset every register still holds its reset value
  logic [5:0] reset_state;

  assign reset_state[0] = (time_info.now == tsx_t'(TIME_LEAD)) && (time_info.live == 2'b01) &&
      !time_info.cur_idx && (time_info.epoch_num == '0) && (time_info.base == '0) &&
      !u_timebase.add_valid_q && !u_timebase.sub_valid_q && !val_req.valid;
  assign reset_state[1] = (u_reconfig.state_q == 2'd0) && !u_reconfig.toggle_q &&
      !u_reconfig.ts_reset_q && !u_reconfig.release_q && !u_reconfig.fe_done_q;
  assign reset_state[2] = (dut.tinfo_q == '0) && !dut.cur_prev_q && (dut.lw_q == '0) &&
      (dut.dfe_m_q == '0) && (dut.fixed_age_q == {2{tsx_t'(2 ** (TSX_W - 1) - 1)}}) &&
      (dut.settle_q == '0);
  assign reset_state[3] = !dut.val_in_q.valid && !dut.val_pend_q && !dut.val_lost_pend_q &&
      !dut.u_self.strip_or_q && (dut.u_self.holdoff_q == '0) && !dut.u_self.v_valid_q &&
      !dut.u_self.req_valid_o && (dut.slot_used == '0) && (dut.head_ptr == '0) &&
      (dut.tail_ptr == '0) && (dut.u_bcast.bptr_q == '0);
  // Only the nodes that the tree drives, the others are undefined
  always_comb begin
    reset_state[4] = (dut.u_horizon.now_stage == '0) && (dut.u_horizon.live_stage == '0) &&
        (horizon == '0);
    for (int e = 0; e < 2; e++) begin
      for (int k = 0; k < TREE_DEPTH; k++) begin
        for (int n = 0; n < (2 ** (TREE_DEPTH - 1) >> k); n++) begin
          reset_state[4] = reset_state[4] && (dut.u_horizon.tree_q[e][k][n] == '0);
        end
      end
    end
  end
  assign reset_state[5] = (bank_age_q == '0) && (drain_cycles_q == '0) &&
      (live_run_q == '0) && (val_gap_q == 5'(VAL_AGE_MAX)) &&
      (request_age_q == 5'(VAL_AGE_MAX)) && (cmd_gap_q == 5'(FRAME_CYCLES));

  for (genvar e = 0; e < 2; e++) begin : g_hz_reset_slicer
    a_hz_inv_reset_slicer :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_vt_props.since_reset_q != '0) ||
       ((dut.g_slicer[e].u_slicer.step_q == SLICER_LOAD) &&
        (dut.g_slicer[e].u_slicer.start_q == '0) && !dut.g_slicer[e].u_slicer.limit_valid_q &&
        !dut.g_slicer[e].u_slicer.final_q && !dut.g_slicer[e].u_slicer.done_q &&
        !dut.g_slicer[e].u_slicer.ready_q && (dut.g_slicer[e].u_slicer.len_m1_q == '0) &&
        (dut.g_slicer[e].u_slicer.dfe_m_q == '0) && (dut.g_slicer[e].u_slicer.margin_q == '0) &&
        (rise_age_q[e] == 3'(RISE_SAT)))));
  end

  for (genvar g = 0; g < 6; g++) begin : g_hz_reset
    a_hz_inv_reset_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_vt_props.since_reset_q != '0) || reset_state[g]));
  end

  // Reach of the bounded runs
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_ctl.release_valid);

endmodule
