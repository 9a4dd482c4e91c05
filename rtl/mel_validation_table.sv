// Validation table
//
// VALIDATEs, strip-OR self-validations and triggerless slices are decided one
// per tick and either take a slot or join a run of refused numbers. Slots are
// broadcast strictly in slot order, each once its windows are complete, its
// hold has ended and every source has a match-queue credit, and the nonempty
// vector that comes back tells the builder which sources to visit. A REJECT
// marks the youngest slot holding its tag, which is then skipped or drained.
module mel_validation_table
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC       = NUM_SRC_MAX,
    parameter int unsigned NUM_SG        = NUM_SG_MAX,
    // Table size and credit depth, which the formal proof can shrink. They hide
    // the package constants of the same name inside this module.
    // verilator lint_off VARHIDDEN
    parameter int unsigned NUM_SLOTS     = mel_pkg::NUM_SLOTS,
    parameter int unsigned SLOT_W        = $clog2(NUM_SLOTS),
    parameter int unsigned MATCH_Q_DEPTH = mel_pkg::MATCH_Q_DEPTH,
    // verilator lint_on VARHIDDEN
    parameter type         req_t         = val_req_t,
    parameter type         slot_t        = slot_info_t,
    parameter type         bcast_t       = mel_pkg::bcast_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     cfg_i,
    input  time_info_t               time_info_i,
    input  req_t                     val_req_i,
    input  cmd_rej_t                 rej_i,
    input  logic       [ NUM_SG-1:0] prompt_i,
    output bcast_t                   bcast_o,
    input  logic       [NUM_SRC-1:0] credit_i,
    input  logic       [NUM_SRC-1:0] ne_i,
    output horizon_t                 horizon_o,
    output slot_t                    slot_o,
    output logic                     slot_ready_o,
    input  logic                     slot_start_i,
    input  logic                     slot_done_i,
    output glb_evt_t                 glb_evt_o
);

  localparam int unsigned PTR_W = SLOT_W + 1;

  // Covers the frame, decode and our own request pipeline for a VALIDATE
  localparam int unsigned VAL_MARGIN = 32;

  // Largest value of COMP_GAMMA and COMP_FOCAL
  localparam int unsigned COMP_LIMIT = 2 ** COMP_W - 1;

  // Covers the prompt pipeline up to the slot write for a self-validation
  localparam int unsigned SELF_MARGIN = 8;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    tsx_t                        now;
    logic                        cur_idx;
    logic [1:0]                  live;
    logic [1:0][TS_W-1:0]        base;
    logic [1:0][EPOCH_NUM_W-1:0] epoch_num;
  } tinfo_t;

  typedef struct packed {
    kind_e                kind;
    logic                 vsrc;
    logic [EVT_NUM_W-1:0] evt_num;
    ts_t                  v_ts;
    logic                 idx;
    slot_win_t            win;
  } alloc_t;

  // Time and bank constants
  tinfo_t       tinfo_q;
  logic         cur_prev_q;
  logic         epoch_switch;
  tsx_t   [1:0] lw_q;
  tsx_t   [1:0] dfe_m_q;
  tsx_t   [1:0] fixed_age_q;
  logic   [1:0] live_now;
  logic   [1:0] mode_validated;
  logic   [1:0] mode_self;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tinfo_q    <= '0;
      cur_prev_q <= 1'b0;
    end else begin
      tinfo_q.now       <= time_info_i.now;
      tinfo_q.cur_idx   <= time_info_i.cur_idx;
      tinfo_q.live      <= time_info_i.live;
      tinfo_q.base      <= time_info_i.base;
      tinfo_q.epoch_num <= time_info_i.epoch_num;
      cur_prev_q        <= tinfo_q.cur_idx;
    end
  end

  assign epoch_switch = (tinfo_q.cur_idx != cur_prev_q);

  // Epoch timestamps are not needed, every time here is on the internal timeline
  logic unused_ts;
  assign unused_ts = ^time_info_i.ts;

  // Global fields serve other units, the horizon leaves out the compensations
  logic unused_glb;
  assign unused_glb = ^cfg_i.glb;

  for (genvar e = 0; e < 2; e++) begin : g_bank
    tsx_t self_age;

    // A released index must look dead at once, because the configuration
    // copies the active bank into it one cycle before our registered live
    // bit drops, and a stale mode would claim or slice for it
    assign live_now[e] = tinfo_q.live[e] && time_info_i.live[e];
    assign mode_validated[e] = live_now[e] && (cfg_i.bank[e].mode == MODE_VALIDATED);
    assign mode_self[e] = live_now[e] && (cfg_i.bank[e].mode == MODE_SELF);
    // A future self-validation takes the delay of whichever bank is current
    // when its strip pulse comes, and a later epoch may use a shorter one.
    // We therefore bound its window start as if the delay were zero.
    assign self_age = lw_q[e] + tsx_t'(SELF_MARGIN);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lw_q[e]        <= '0;
        dfe_m_q[e]     <= '0;
        // Oldest possible age until the bank constants have settled
        fixed_age_q[e] <= {1'b0, {(TSX_W - 1) {1'b1}}};
      end else begin
        lw_q[e] <= tsx_t'(cfg_i.bank[e].latency) + tsx_t'(cfg_i.bank[e].window);
        dfe_m_q[e] <= tsx_t'(cfg_i.bank[e].dfe) + tsx_t'(M_IN) +
                      (cfg_i.bank[e].fine_en ? tsx_t'(OFF_MARGIN) : tsx_t'(0));
        // A compensation write applies from the next VALIDATE frame on, and
        // a hit that the old value let expire cannot come back. The bound of
        // a future VALIDATE therefore takes the largest compensation rather
        // than the registers, so a write never moves the horizon.
        case (cfg_i.bank[e].mode)
          MODE_VALIDATED: fixed_age_q[e] <= lw_q[e] + tsx_t'(COMP_LIMIT + VAL_MARGIN);
          MODE_SELF:      fixed_age_q[e] <= self_age;
          default:        fixed_age_q[e] <= '0;
        endcase
      end
    end
  end

  // The horizon stays invalid until the bank constants above have settled
  // after reset, since an invalid horizon only delays expiry
  logic [2:0] settle_q;
  logic [1:0] horizon_live;
  logic [1:0] newly_live;
  logic [1:0] coming_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[1:0], 1'b1};
    end
  end

  // A newly live index joins the horizon one cycle late. In its switch cycle
  // the slicer still shows the index's previous life, which could put the
  // horizon after X - m and expire new-epoch hits corrected below X. For the
  // same reason the horizon pipeline drops the index one cycle before X,
  // since a timestamp reset in the release cycle brings an index back while
  // its old epoch's horizon is still in the tree.
  for (genvar e = 0; e < 2; e++) begin : g_newly_live
    assign newly_live[e]  = epoch_switch && (tinfo_q.cur_idx == 1'(e));
    assign coming_live[e] = time_info_i.live[e] && !tinfo_q.live[e];
  end

  assign horizon_live = settle_q[2] ? (live_now & ~newly_live) : 2'b00;

  // ---------------------------------------------------------------------
  // Request sources
  // ---------------------------------------------------------------------

  // VALIDATE capture and window starts
  req_t             val_in_q;
  logic             val_pend_q;
  logic             val_lost_pend_q;
  logic             val_vsrc_q;
  logic [TAG_W-1:0] val_tag_q;
  logic [TAG_W-1:0] val_lost_q;
  ts_t              val_v_ts_q;
  tsx_t [      1:0] val_start_q;
  logic             val_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      val_in_q <= '0;
    end else begin
      val_in_q <= val_req_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      val_pend_q      <= 1'b0;
      val_lost_pend_q <= 1'b0;
      val_vsrc_q      <= 1'b0;
      val_tag_q       <= '0;
      val_lost_q      <= '0;
      val_v_ts_q      <= '0;
      val_start_q     <= '0;
    end else begin
      if (val_take) begin
        if (val_lost_pend_q) begin
          val_lost_pend_q <= 1'b0;
        end else begin
          val_pend_q <= 1'b0;
        end
      end
      if (val_in_q.valid) begin
        val_pend_q      <= 1'b1;
        val_lost_pend_q <= (val_in_q.lost_cnt != '0);
        val_vsrc_q      <= val_in_q.vsrc;
        val_tag_q       <= val_in_q.tag;
        val_lost_q      <= val_in_q.lost_cnt;
        val_v_ts_q      <= val_in_q.v_ts;
        for (int e = 0; e < 2; e++) begin
          val_start_q[e] <= val_in_q.v - lw_q[e];
        end
      end
    end
  end

  // Strip-OR self-validation
  logic       self_valid;
  ts_t        self_v_ts;
  logic       self_idx;
  tsx_t [1:0] self_start;

  mel_vt_self #(
      .NUM_SG(NUM_SG)
  ) u_self (
      .clk        (clk),
      .rst_n      (rst_n),
      .prompt_i   (prompt_i),
      .now_i      (tinfo_q.now),
      .cur_idx_i  (tinfo_q.cur_idx),
      .bank_i     (cfg_i.bank),
      .base_i     (tinfo_q.base),
      .lw_i       (lw_q),
      .req_valid_o(self_valid),
      .req_v_ts_o (self_v_ts),
      .req_idx_o  (self_idx),
      .req_start_o(self_start)
  );

  // Triggerless slices, one generator per epoch index
  logic [1:0]            slice_valid;
  logic [1:0]            slice_take;
  tsx_t [1:0]            slice_start;
  logic [1:0][WIN_W-1:0] slice_width;
  ts_t  [1:0]            slice_v_ts;
  logic [1:0]            slice_next_valid;
  tsx_t [1:0]            slice_next_start;

  for (genvar e = 0; e < 2; e++) begin : g_slicer
    mel_vt_slicer #(
        .IDX(1'(e))
    ) u_slicer (
        .clk         (clk),
        .rst_n       (rst_n),
        .now_i       (tinfo_q.now),
        .cur_idx_i   (tinfo_q.cur_idx),
        .switch_i    (epoch_switch),
        .live_i      (live_now[e]),
        .mode_i      (cfg_i.bank[e].mode),
        .slice_len_i (cfg_i.bank[e].slice_len),
        .dfe_i       (cfg_i.bank[e].dfe),
        .fine_en_i   (cfg_i.bank[e].fine_en),
        .base_i      (tinfo_q.base[e]),
        .req_valid_o (slice_valid[e]),
        .req_take_i  (slice_take[e]),
        .req_start_o (slice_start[e]),
        .req_width_o (slice_width[e]),
        .req_v_ts_o  (slice_v_ts[e]),
        .next_valid_o(slice_next_valid[e]),
        .next_start_o(slice_next_start[e])
    );
  end

  // ---------------------------------------------------------------------
  // Slot storage
  // ---------------------------------------------------------------------

  logic   [NUM_SLOTS-1:0]                  slot_used;
  logic   [NUM_SLOTS-1:0]                  slot_run_only;
  logic   [NUM_SLOTS-1:0]                  slot_started;
  logic   [NUM_SLOTS-1:0]                  slot_ne_back;
  logic   [NUM_SLOTS-1:0]                  slot_rejected;
  alloc_t [NUM_SLOTS-1:0]                  slot_info;
  logic   [NUM_SLOTS-1:0][            1:0] slot_lanes;
  logic   [NUM_SLOTS-1:0][EPOCH_NUM_W-1:0] slot_epoch_num;
  logic   [NUM_SLOTS-1:0][    NUM_SRC-1:0] slot_nonempty;
  run_t   [NUM_SLOTS-1:0][            2:0] slot_runs;
  tsx_t   [NUM_SLOTS-1:0]                  slot_hold;

  ptr_t                                    head_ptr;
  ptr_t                                    tail_ptr;
  logic                                    full;
  logic   [   SLOT_W-1:0]                  head_idx;

  assign head_idx = head_ptr[SLOT_W-1:0];

  // ---------------------------------------------------------------------
  // Decision: one request per tick
  // ---------------------------------------------------------------------

  typedef enum logic [2:0] {
    DEC_NONE,
    DEC_SELF,
    DEC_LOST,
    DEC_VALIDATE,
    DEC_SLICE_OLD,
    DEC_SLICE_CUR
  } decision_e;

  decision_e                  decision;
  logic                       old_idx;
  logic                       do_alloc;
  logic                       do_run;
  kind_e                      run_kind;
  logic      [ EVT_NUM_W-1:0] run_first;
  logic      [ RUN_CNT_W-1:0] run_count;
  logic      [RUN_FLAG_W-1:0] run_flags;
  alloc_t                     alloc;
  logic      [ EVT_NUM_W-1:0] self_cnt_q;
  logic      [ EVT_NUM_W-1:0] slice_cnt_q;

  assign old_idx = !tinfo_q.cur_idx;

  always_comb begin
    if (self_valid) begin
      decision = DEC_SELF;
    end else if (val_pend_q && val_lost_pend_q) begin
      decision = DEC_LOST;
    end else if (val_pend_q) begin
      decision = DEC_VALIDATE;
    end else if (slice_valid[old_idx]) begin
      decision = DEC_SLICE_OLD;
    end else if (slice_valid[tinfo_q.cur_idx]) begin
      decision = DEC_SLICE_CUR;
    end else begin
      decision = DEC_NONE;
    end
  end

  assign val_take = (decision == DEC_LOST) || (decision == DEC_VALIDATE);

  always_comb begin
    slice_take = '0;
    if (decision == DEC_SLICE_OLD) begin
      slice_take[old_idx] = 1'b1;
    end
    if (decision == DEC_SLICE_CUR) begin
      slice_take[tinfo_q.cur_idx] = 1'b1;
    end
  end

  // Request fields
  always_comb begin
    alloc = '0;
    case (decision)
      DEC_SELF: begin
        alloc.kind      = KIND_SELF;
        alloc.evt_num   = self_cnt_q;
        alloc.v_ts      = self_v_ts;
        alloc.idx       = self_idx;
        alloc.win.claim = mode_self;
        alloc.win.start = self_start;
        for (int e = 0; e < 2; e++) begin
          alloc.win.width[e] = cfg_i.bank[e].window;
        end
      end
      DEC_SLICE_OLD, DEC_SLICE_CUR: begin
        alloc.kind                 = KIND_SLICE;
        alloc.evt_num              = slice_cnt_q;
        alloc.idx                  = (decision == DEC_SLICE_OLD) ? old_idx : tinfo_q.cur_idx;
        alloc.v_ts                 = slice_v_ts[alloc.idx];
        alloc.win.claim[alloc.idx] = 1'b1;
        alloc.win.start[alloc.idx] = slice_start[alloc.idx];
        alloc.win.width[alloc.idx] = slice_width[alloc.idx];
      end
      default: begin
        alloc.kind      = KIND_VALIDATE;
        alloc.vsrc      = val_vsrc_q;
        alloc.evt_num   = EVT_NUM_W'(val_tag_q);
        alloc.v_ts      = val_v_ts_q;
        alloc.idx       = tinfo_q.cur_idx;
        alloc.win.claim = mode_validated;
        alloc.win.start = val_start_q;
        for (int e = 0; e < 2; e++) begin
          alloc.win.width[e] = cfg_i.bank[e].window;
        end
      end
    endcase
  end

  // Allocation or refusal
  always_comb begin
    do_alloc  = 1'b0;
    do_run    = 1'b0;
    run_kind  = alloc.kind;
    run_first = alloc.evt_num;
    run_count = RUN_CNT_W'(1);
    run_flags = '0;
    case (decision)
      DEC_NONE: ;
      DEC_LOST: begin
        do_run    = 1'b1;
        run_first = EVT_NUM_W'(TAG_W'(val_tag_q - val_lost_q));
        run_count = RUN_CNT_W'(val_lost_q);
        run_flags[RUN_LOST] = 1'b1;
      end
      DEC_VALIDATE: begin
        if (mode_validated == '0) begin
          do_run = 1'b1;
          run_flags[RUN_NO_EPOCH] = 1'b1;
        end else if (full) begin
          do_run = 1'b1;
          run_flags[RUN_FULL] = 1'b1;
        end else begin
          do_alloc = 1'b1;
        end
      end
      default: begin
        if (full) begin
          do_run = 1'b1;
          run_flags[RUN_FULL] = 1'b1;
        end else begin
          do_alloc = 1'b1;
        end
      end
    endcase
  end

  // Hold end
  // Only a VALIDATE slot waits for the second-level decision. The others store
  // their placement tick, which has always passed by the completeness check.
  tsx_t alloc_hold;

  assign alloc_hold = tinfo_q.now +
                      ((decision == DEC_VALIDATE) ? tsx_t'(cfg_i.glb.l2_hold) : tsx_t'(0));

  // Event counters of self-validations and slices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_cnt_q  <= '0;
      slice_cnt_q <= '0;
    end else begin
      if (decision == DEC_SELF) begin
        self_cnt_q <= self_cnt_q + 1'b1;
      end
      if (slice_take != '0) begin
        slice_cnt_q <= slice_cnt_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Broadcast
  // ---------------------------------------------------------------------

  slot_win_t [NUM_SLOTS-1:0]      slot_win;
  logic      [NUM_SLOTS-1:0][1:0] slot_claim;

  // Claims of a released epoch
  // A self-validation can claim a window of the old epoch that lies wholly
  // after that epoch's end, and such a window stays in the slot after the
  // release. We drop every claim of an index when it is released, because a
  // later epoch on the same index would otherwise be judged by it.
  logic      [          1:0]      released;
  logic      [NUM_SLOTS-1:0][1:0] claim_dropped_q;
  logic      [   SLOT_W-1:0]      tail_idx;

  assign released = tinfo_q.live & ~time_info_i.live;
  assign tail_idx = tail_ptr[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_dropped_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (do_alloc && (tail_idx == SLOT_W'(i))) begin
          claim_dropped_q[i] <= released;
        end else begin
          claim_dropped_q[i] <= claim_dropped_q[i] | released;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot_window
    assign slot_claim[i]     = slot_info[i].win.claim & ~claim_dropped_q[i];
    assign slot_win[i].claim = slot_claim[i];
    assign slot_win[i].start = slot_info[i].win.start;
    assign slot_win[i].width = slot_info[i].win.width;
  end

  // Far window starts
  // A slot can wait behind stalled lanes for longer than the modular compare
  // reaches, so each claimed window start is marked far once it is FAR_AGE
  // ticks old. The mark is set while the age still reads true, and it stays
  // until the slot is taken again.
  logic [NUM_SLOTS-1:0][1:0] slot_far_q;
  logic [NUM_SLOTS-1:0][1:0] far_mark_q;

  function automatic logic far_age(tsx_t now, tsx_t t);
    tsx_t age;
    age = now - t;
    return !age[TSX_W-1] && (age >= tsx_t'(FAR_AGE));
  endfunction

  // The sources see each new mark in the tick in which it is set, together
  // with the broadcast bus, so a far broadcast never overtakes its own mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_far_q <= '0;
      far_mark_q <= '0;
    end else begin
      for (int i = 0; i < NUM_SLOTS; i++) begin
        for (int e = 0; e < 2; e++) begin
          far_mark_q[i][e] <= 1'b0;
          if (do_alloc && (tail_idx == SLOT_W'(i))) begin
            slot_far_q[i][e] <= 1'b0;
          end else if (slot_used[i] && !slot_run_only[i] && slot_info[i].win.claim[e] &&
                       far_age(tinfo_q.now, slot_info[i].win.start[e])) begin
            slot_far_q[i][e] <= 1'b1;
            far_mark_q[i][e] <= !slot_far_q[i][e];
          end
        end
      end
    end
  end

  logic              skip_valid;
  logic [SLOT_W-1:0] skip_slot;
  bcast_t            slot_bcast;

  mel_vt_broadcast #(
      .NUM_SRC      (NUM_SRC),
      .NUM_SLOTS    (NUM_SLOTS),
      .SLOT_W       (SLOT_W),
      .MATCH_Q_DEPTH(MATCH_Q_DEPTH),
      .bcast_t      (bcast_t)
  ) u_bcast (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (tinfo_q.now),
      .base_i      (tinfo_q.base),
      .dfe_m_i     (dfe_m_q),
      .head_i      (head_ptr),
      .tail_i      (tail_ptr),
      .run_only_i  (slot_run_only),
      .rejected_i  (slot_rejected),
      .win_i       (slot_win),
      .hold_i      (slot_hold),
      .far_i       (slot_far_q),
      .credit_i    (credit_i),
      .bcast_o     (slot_bcast),
      .skip_valid_o(skip_valid),
      .skip_slot_o (skip_slot),
      .slot_ready_o(slot_ready_o)
  );

  always_comb begin
    bcast_o          = slot_bcast;
    bcast_o.far_mark = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      bcast_o.far_mark[i] = far_mark_q[i];
    end
  end

  // ---------------------------------------------------------------------
  // Second-level reject
  // ---------------------------------------------------------------------

  logic [NUM_SLOTS-1:0]            slot_holder;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] slot_tag;
  logic                            reject_valid;
  logic                            reject_unmatched;
  logic                            reject_placed;
  logic [   SLOT_W-1:0]            reject_slot;
  logic                            reject_taken;

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot_tag
    assign slot_holder[i] = slot_used[i] && !slot_run_only[i] &&
                            (slot_info[i].kind == KIND_VALIDATE);
    assign slot_tag[i] = slot_info[i].evt_num[TAG_W-1:0];
  end

  mel_vt_reject #(
      .NUM_SLOTS(NUM_SLOTS),
      .SLOT_W   (SLOT_W)
  ) u_reject (
      .clk               (clk),
      .rst_n             (rst_n),
      .rej_i             (rej_i),
      .head_i            (head_ptr),
      .tail_i            (tail_ptr),
      .holder_i          (slot_holder),
      .tag_i             (slot_tag),
      .started_i         (slot_started),
      .slot_start_i      (slot_start_i),
      .val_valid_i       (decision == DEC_VALIDATE),
      .val_placed_i      (do_alloc),
      .val_tag_i         (val_tag_q),
      .lost_valid_i      (decision == DEC_LOST),
      .lost_first_i      (TAG_W'(val_tag_q - val_lost_q)),
      .lost_count_i      (val_lost_q),
      .reject_valid_o    (reject_valid),
      .reject_unmatched_o(reject_unmatched),
      .reject_placed_o   (reject_placed),
      .reject_slot_o     (reject_slot)
  );

  // ---------------------------------------------------------------------
  // Slot ring
  // ---------------------------------------------------------------------

  mel_vt_slots #(
      .NUM_SRC  (NUM_SRC),
      .NUM_SLOTS(NUM_SLOTS),
      .SLOT_W   (SLOT_W),
      .info_t   (alloc_t)
  ) u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid_i    (do_alloc),
      .alloc_info_i     (alloc),
      .alloc_lanes_i    (cfg_i.bank[alloc.idx].lanes_m1),
      .alloc_epoch_num_i(tinfo_q.epoch_num[alloc.idx]),
      .alloc_hold_i     (alloc_hold),
      .run_valid_i      (do_run),
      .run_kind_i       (run_kind),
      .run_first_i      (run_first),
      .run_count_i      (run_count),
      .run_flags_i      (run_flags),
      .bcast_valid_i    (bcast_o.valid),
      .bcast_slot_i     (bcast_o.slot),
      .ne_i             (ne_i),
      .slot_start_i     (slot_start_i),
      .slot_done_i      (slot_done_i),
      .reject_valid_i   (reject_valid && reject_placed),
      .reject_slot_i    (reject_slot),
      .skip_valid_i     (skip_valid),
      .skip_slot_i      (skip_slot),
      .reject_taken_o   (reject_taken),
      .full_o           (full),
      .head_o           (head_ptr),
      .tail_o           (tail_ptr),
      .used_o           (slot_used),
      .run_only_o       (slot_run_only),
      .started_o        (slot_started),
      .ne_back_o        (slot_ne_back),
      .rejected_o       (slot_rejected),
      .nonempty_o       (slot_nonempty),
      .runs_o           (slot_runs),
      .info_o           (slot_info),
      .lanes_o          (slot_lanes),
      .epoch_num_o      (slot_epoch_num),
      .hold_o           (slot_hold)
  );

  // ---------------------------------------------------------------------
  // Horizon
  // ---------------------------------------------------------------------

  logic [NUM_SLOTS-1:0][1:0] hz_valid;
  tsx_t [NUM_SLOTS-1:0][1:0] hz_start;

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      for (int e = 0; e < 2; e++) begin
        hz_valid[i][e] = slot_used[i] && !slot_run_only[i] && !slot_ne_back[i] && slot_claim[i][e];
        hz_start[i][e] = slot_info[i].win.start[e];
      end
    end
  end

  mel_vt_horizon #(
      .NUM_CAND(NUM_SLOTS)
  ) u_horizon (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (tinfo_q.now),
      .live_i      (horizon_live),
      .restart_i   (coming_live),
      .cand_valid_i(hz_valid),
      .cand_start_i(hz_start),
      .cand_far_i  (slot_far_q),
      .next_valid_i(slice_next_valid),
      .next_start_i(slice_next_start),
      .fixed_age_i (fixed_age_q),
      .horizon_o   (horizon_o)
  );

  // ---------------------------------------------------------------------
  // Oldest slot toward the builder, monitor pulses
  // ---------------------------------------------------------------------

  slot_t slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q.valid     <= slot_used[head_idx] &&
                          (slot_run_only[head_idx] || slot_ne_back[head_idx]) && !slot_done_i;
      slot_q.slot <= head_idx;
      slot_q.run_only <= slot_run_only[head_idx];
      // A take at the head in this cycle is passed on too, so a start in the
      // next cycle sees every reject applied before it
      slot_q.rejected <= slot_rejected[head_idx] || (reject_taken && (reject_slot == head_idx));
      slot_q.kind <= slot_info[head_idx].kind;
      slot_q.vsrc <= slot_info[head_idx].vsrc;
      slot_q.epoch_num <= slot_epoch_num[head_idx];
      slot_q.evt_num <= slot_info[head_idx].evt_num;
      slot_q.v_ts <= slot_info[head_idx].v_ts;
      slot_q.lanes_m1 <= slot_lanes[head_idx];
      slot_q.nonempty <= NUM_SRC_MAX'(slot_nonempty[head_idx]);
      slot_q.runs <= slot_runs[head_idx];
    end
  end

  assign slot_o = slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_evt_o <= '0;
    end else begin
      glb_evt_o.validation       <= do_alloc;
      glb_evt_o.busy             <= do_run && run_flags[RUN_FULL];
      glb_evt_o.lost             <= (decision == DEC_LOST) ? val_lost_q : '0;
      glb_evt_o.reject_taken     <= reject_taken;
      glb_evt_o.reject_late      <= reject_valid && !reject_unmatched && !reject_taken;
      glb_evt_o.reject_unmatched <= reject_valid && reject_unmatched;
    end
  end

`ifndef SYNTHESIS
  a_start_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_start_i |-> (slot_q.valid && !slot_started[head_idx]));

  // A released index is claimed by no slot that can be broadcast, from the
  // cycle after its release. Run-only slots keep the payload of an earlier
  // slot, which is never read.
  for (genvar e = 0; e < 2; e++) begin : g_released_claims
    for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_slot
      a_released_not_claimed :
      assert property (@(posedge clk) disable iff (!rst_n)
        (slot_used[i] && !slot_run_only[i] && !time_info_i.live[e] && !tinfo_q.live[e]) |->
        !slot_claim[i][e]);
    end
  end

  // Frames are 16 ticks apart, so every VALIDATE is decided well clear of the
  // lookup, which runs in the cycle before the reject is applied. The tag
  // record takes a decision two cycles late, so the cycle before the lookup
  // must be clear too.
  a_reject_clear_of_validate :
  assert property (@(posedge clk) disable iff (!rst_n) reject_valid |-> $past(
      !val_pend_q && !val_in_q.valid
  ) && $past(
      !val_pend_q, 2
  ));

  a_val_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) val_in_q.valid |-> !val_pend_q);

  // A VALIDATE on its way to a slot still finds every hit of its windows.
  // Together with a horizon that never moves back in a validated epoch, this
  // means that no hit it claims has been expired before. An epoch holds no
  // hit before its first tick, so times before it are taken as that tick.
  // The first tick is only compared while the epoch is younger than 2^16
  // ticks, because an older stored time reads as being in the future.
  horizon_t       horizon_prev_q;
  logic     [1:0] validated_prev_q;
  logic     [1:0] live_prev_q;
  tsx_t     [1:0] first_tick_q;
  logic     [1:0] young_q;

  function automatic tsx_t not_before(tsx_t t, tsx_t first, logic young);
    return (young && tsx_before(t, first)) ? first : t;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_prev_q   <= '0;
      validated_prev_q <= '0;
      live_prev_q      <= '0;
      first_tick_q     <= '0;
      young_q          <= '0;
    end else begin
      horizon_prev_q   <= horizon_o;
      validated_prev_q <= mode_validated;
      live_prev_q      <= live_now;
      for (int e = 0; e < 2; e++) begin
        if (live_now[e] && !live_prev_q[e]) begin
          first_tick_q[e] <= tinfo_q.now;
          young_q[e]      <= 1'b1;
        end else if (tsx_t'(tinfo_q.now - first_tick_q[e]) >= tsx_t'(2 ** 16)) begin
          young_q[e] <= 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_val_horizon
    tsx_t horizon_now;
    tsx_t horizon_prev;
    tsx_t val_start;

    assign horizon_now  = not_before(horizon_o.time_x[e], first_tick_q[e], young_q[e]);
    assign horizon_prev = not_before(horizon_prev_q.time_x[e], first_tick_q[e], young_q[e]);
    assign val_start    = not_before(val_start_q[e], first_tick_q[e], young_q[e]);

    a_horizon_not_back :
    assert property (@(posedge clk) disable iff (!rst_n)
      (horizon_o.valid[e] && horizon_prev_q.valid[e] && mode_validated[e] &&
       validated_prev_q[e] && !horizon_o.far_past[e] && !horizon_prev_q.far_past[e]) |->
      !tsx_before(
        horizon_now, horizon_prev
    ));

    a_val_inside_horizon :
    assert property (@(posedge clk) disable iff (!rst_n)
      (val_pend_q && mode_validated[e] && horizon_o.valid[e] && !horizon_o.far_past[e]) |->
      !tsx_before(
        val_start, horizon_now
    ));
  end

  // Completeness with the margin
  // A broadcast window of a live index is complete by that index's own bank.
  // The bank must have held for the length of the completeness pipeline,
  // which leaves out the few cycles around a release copy.
  localparam int unsigned BANK_STEADY = 8;

  logic [1:0][3:0] bank_steady_q;
  epoch_cfg_t [1:0] bank_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_steady_q <= '0;
      bank_prev_q   <= '0;
    end else begin
      bank_prev_q <= cfg_i.bank;
      for (int e = 0; e < 2; e++) begin
        if (cfg_i.bank[e] != bank_prev_q[e]) begin
          bank_steady_q[e] <= '0;
        end else if (bank_steady_q[e] != 4'(BANK_STEADY)) begin
          bank_steady_q[e] <= bank_steady_q[e] + 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_complete
    tsx_t due;

    assign due = bcast_o.win[e].start + tsx_t'(bcast_o.win[e].width) +
                 tsx_t'(cfg_i.bank[e].dfe) + tsx_t'(M_IN) +
                 (cfg_i.bank[e].fine_en ? tsx_t'(OFF_MARGIN) : tsx_t'(0));

    a_complete_with_margin :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bcast_o.valid && bcast_o.win[e].claim && !bcast_o.win[e].far_past && live_now[e] &&
       (bank_steady_q[e] == 4'(BANK_STEADY))) |->
      !tsx_before(
        tinfo_q.now - tsx_t'(1), due
    ));
  end

  // Far marks
  // A mark clears only when its slot is taken again, and a claimed window
  // start of a slot in use is marked by the cycle after it turns FAR_AGE old
  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_far_mark
    for (genvar e = 0; e < 2; e++) begin : g_index
      a_far_mark_sticky :
      assert property (@(posedge clk) disable iff (!rst_n)
        ($past(slot_far_q[i][e]) && !slot_far_q[i][e]) |->
        $past(do_alloc && (tail_idx == SLOT_W'(i))));

      a_far_mark_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
        far_mark_q[i][e] == (slot_far_q[i][e] && !$past(slot_far_q[i][e])));

      a_far_mark_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
        (slot_used[i] && !slot_run_only[i] && slot_info[i].win.claim[e] &&
         (tsx_t'(tinfo_q.now - slot_info[i].win.start[e]) == tsx_t'(FAR_AGE + 1))) |->
        slot_far_q[i][e]);
    end
  end

  // Horizon of a newly live index
  // From the switch to the tick X of index e, no hit of e before X - m can be
  // claimed, so the horizon of e must stay at or before X - m while anything
  // may still claim X - m. In triggerless mode that lasts until the first
  // slice has its nonempty bits back. Otherwise it lasts while a future
  // validation may still reach X - m by the fixed bound of the mode.
  logic [1:0]             fresh_q;
  tsx_t [1:0]             fresh_floor_q;
  logic [1:0]             fresh_placed_q;
  logic [1:0][SLOT_W-1:0] fresh_slot_q;
  logic [1:0]             fresh_reach;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q        <= '0;
      fresh_floor_q  <= '0;
      fresh_placed_q <= '0;
      fresh_slot_q   <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (newly_live[e]) begin
          fresh_q[e] <= 1'b1;
          fresh_placed_q[e] <= 1'b0;
          fresh_floor_q[e]  <= tinfo_q.now -
                               (cfg_i.bank[e].fine_en ? tsx_t'(OFF_MARGIN) : tsx_t'(0));
        end else if (!live_now[e]) begin
          fresh_q[e] <= 1'b0;
        end else if (cfg_i.bank[e].mode == MODE_TRIGGERLESS) begin
          // A refused first slice loses its hits as busy, which ends the check
          if (slice_take[e] && !fresh_placed_q[e]) begin
            fresh_placed_q[e] <= 1'b1;
            fresh_slot_q[e]   <= tail_idx;
            fresh_q[e]        <= do_alloc;
          end
          if (fresh_placed_q[e] && slot_ne_back[fresh_slot_q[e]]) begin
            fresh_q[e] <= 1'b0;
          end
        end else if (!fresh_reach[e]) begin
          fresh_q[e] <= 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_fresh
    assign fresh_reach[e] = (cfg_i.bank[e].mode != MODE_OFF) && tsx_before(
        tinfo_q.now, fresh_floor_q[e] + fixed_age_q[e]
    );

    a_fresh_horizon_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
      (fresh_q[e] && horizon_o.valid[e] && !horizon_o.far_past[e]) |-> !tsx_before(
        fresh_floor_q[e], horizon_o.time_x[e]
    ));

    a_first_slice_at_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
      (fresh_q[e] && do_alloc && slice_take[e] && !fresh_placed_q[e]) |->
      (slice_start[e] == fresh_floor_q[e]));
  end
`endif

endmodule
