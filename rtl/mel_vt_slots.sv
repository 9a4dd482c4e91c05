// Slot ring of the validation table
//
// Accepted requests take the slot at the tail and the builder frees slots at
// the head, so the ring holds them in arrival order. A refused request joins
// the run of its kind on the youngest slot, or opens a run-only slot when the
// builder has already started that slot or the ring is empty. Each slot also
// keeps its payload and the nonempty vector that the sources return
// NE_LATENCY cycles after its broadcast, or an empty one when the broadcast
// skips it as rejected.
module mel_vt_slots
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC   = NUM_SRC_MAX,
    // verilator lint_off VARHIDDEN
    parameter int unsigned NUM_SLOTS = mel_pkg::NUM_SLOTS,  // hides the package count
    parameter int unsigned SLOT_W    = $clog2(NUM_SLOTS),
    // verilator lint_on VARHIDDEN
    parameter type         info_t    = logic
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     alloc_valid_i,
    input  info_t                                    alloc_info_i,
    input  logic  [            1:0]                  alloc_lanes_i,
    input  logic  [EPOCH_NUM_W-1:0]                  alloc_epoch_num_i,
    input  tsx_t                                     alloc_hold_i,
    input  logic                                     run_valid_i,
    input  kind_e                                    run_kind_i,
    input  logic  [  EVT_NUM_W-1:0]                  run_first_i,
    input  logic  [  RUN_CNT_W-1:0]                  run_count_i,
    input  logic  [ RUN_FLAG_W-1:0]                  run_flags_i,
    input  logic                                     bcast_valid_i,
    input  logic  [     SLOT_W-1:0]                  bcast_slot_i,
    input  logic  [    NUM_SRC-1:0]                  ne_i,
    input  logic                                     slot_start_i,
    input  logic                                     slot_done_i,
    input  logic                                     reject_valid_i,
    input  logic  [     SLOT_W-1:0]                  reject_slot_i,
    input  logic                                     skip_valid_i,
    input  logic  [     SLOT_W-1:0]                  skip_slot_i,
    output logic                                     reject_taken_o,
    output logic                                     full_o,
    output logic  [       SLOT_W:0]                  head_o,
    output logic  [       SLOT_W:0]                  tail_o,
    output logic  [  NUM_SLOTS-1:0]                  used_o,
    output logic  [  NUM_SLOTS-1:0]                  run_only_o,
    output logic  [  NUM_SLOTS-1:0]                  started_o,
    output logic  [  NUM_SLOTS-1:0]                  ne_back_o,
    output logic  [  NUM_SLOTS-1:0]                  rejected_o,
    output logic  [  NUM_SLOTS-1:0][    NUM_SRC-1:0] nonempty_o,
    output run_t  [  NUM_SLOTS-1:0][            2:0] runs_o,
    output info_t [  NUM_SLOTS-1:0]                  info_o,
    output logic  [  NUM_SLOTS-1:0][            1:0] lanes_o,
    output logic  [  NUM_SLOTS-1:0][EPOCH_NUM_W-1:0] epoch_num_o,
    output tsx_t  [  NUM_SLOTS-1:0]                  hold_o
);

  localparam int unsigned PTR_W = SLOT_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  // Ring state
  logic  [NUM_SLOTS-1:0]                  used_q;
  logic  [NUM_SLOTS-1:0]                  run_only_q;
  logic  [NUM_SLOTS-1:0]                  started_q;
  logic  [NUM_SLOTS-1:0]                  ne_back_q;
  logic  [NUM_SLOTS-1:0]                  rejected_q;
  info_t [NUM_SLOTS-1:0]                  info_q;
  logic  [NUM_SLOTS-1:0][            1:0] lanes_q;
  logic  [NUM_SLOTS-1:0][EPOCH_NUM_W-1:0] epoch_num_q;
  logic  [NUM_SLOTS-1:0][    NUM_SRC-1:0] nonempty_q;
  run_t  [NUM_SLOTS-1:0][            2:0] runs_q;
  tsx_t  [NUM_SLOTS-1:0]                  hold_q;

  ptr_t                                   head_q;
  ptr_t                                   tail_q;
  ptr_t                                   count;
  ptr_t                                   youngest;
  logic                                   full;
  logic                                   youngest_started;

  assign count = tail_q - head_q;
  assign full = (count == ptr_t'(NUM_SLOTS));
  assign youngest = tail_q - ptr_t'(1);
  assign youngest_started = started_q[youngest[SLOT_W-1:0]] ||
                            (slot_start_i && (youngest == head_q));

  // Nonempty return
  logic [NE_LATENCY-1:0]             ne_wait;
  logic [NE_LATENCY-1:0][SLOT_W-1:0] ne_wait_slot;
  logic                              ne_capture;
  logic [    SLOT_W-1:0]             ne_slot;

  mel_delay_line #(
      .T    (logic),
      .DEPTH(NE_LATENCY)
  ) u_ne_wait (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_i   (bcast_valid_i),
      .stage_o(ne_wait)
  );

  mel_delay_line #(
      .T    (logic [SLOT_W-1:0]),
      .DEPTH(NE_LATENCY)
  ) u_ne_wait_slot (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_i   (bcast_slot_i),
      .stage_o(ne_wait_slot)
  );

  assign ne_capture = ne_wait[NE_LATENCY-1];
  assign ne_slot    = ne_wait_slot[NE_LATENCY-1];

  // Run placement
  logic               new_slot;
  logic               run_new_slot;
  logic [ SLOT_W-1:0] run_target;
  logic [ SLOT_W-1:0] tail_idx;
  logic [ SLOT_W-1:0] head_idx;
  run_t               run_old;
  run_t               run_next;
  logic [RUN_CNT_W:0] run_sum;

  assign tail_idx     = tail_q[SLOT_W-1:0];
  assign head_idx     = head_q[SLOT_W-1:0];

  // The target slot is chosen without run_valid_i, which settles late, and it
  // only matters in a cycle with a refusal
  assign new_slot     = (count == '0) || youngest_started;
  assign run_new_slot = run_valid_i && new_slot;
  assign run_target   = new_slot ? tail_idx : youngest[SLOT_W-1:0];
  assign run_old      = runs_q[run_target][run_kind_i];
  assign run_sum      = {1'b0, run_old.count} + {1'b0, run_count_i};

  always_comb begin
    run_next = run_old;
    if (run_new_slot || !run_old.valid) begin
      run_next.valid = 1'b1;
      run_next.first = run_first_i;
      run_next.count = run_count_i;
      run_next.flags = run_flags_i;
    end else begin
      run_next.count = run_sum[RUN_CNT_W] ? '1 : run_sum[RUN_CNT_W-1:0];
      run_next.flags = run_old.flags | run_flags_i;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (alloc_valid_i || run_new_slot) begin
        tail_q <= tail_q + ptr_t'(1);
      end
      if (slot_done_i) begin
        head_q <= head_q + ptr_t'(1);
      end
    end
  end

  // Reject take
  // A slot that the builder starts in this cycle is already late.
  logic reject_taken;

  assign reject_taken = reject_valid_i && !started_q[reject_slot_i] &&
                        !(slot_start_i && (reject_slot_i == head_idx));

  // Slot control bits and runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q     <= '0;
      run_only_q <= '0;
      started_q  <= '0;
      ne_back_q  <= '0;
      rejected_q <= '0;
      runs_q     <= '0;
      nonempty_q <= '0;
    end else begin
      if (slot_start_i) begin
        started_q[head_idx] <= 1'b1;
      end
      if (reject_taken) begin
        rejected_q[reject_slot_i] <= 1'b1;
      end
      if (slot_done_i) begin
        used_q[head_idx] <= 1'b0;
      end
      if (ne_capture) begin
        ne_back_q[ne_slot]  <= 1'b1;
        nonempty_q[ne_slot] <= ne_i;
      end
      if (skip_valid_i) begin
        ne_back_q[skip_slot_i]  <= 1'b1;
        nonempty_q[skip_slot_i] <= '0;
      end
      if (alloc_valid_i || run_new_slot) begin
        used_q[tail_idx]     <= 1'b1;
        run_only_q[tail_idx] <= run_new_slot;
        started_q[tail_idx]  <= 1'b0;
        ne_back_q[tail_idx]  <= 1'b0;
        rejected_q[tail_idx] <= 1'b0;
        runs_q[tail_idx]     <= '0;
      end
      if (run_valid_i) begin
        runs_q[run_target][run_kind_i] <= run_next;
      end

      // A VALIDATE run numbers six-bit tags, and only a full table refuses a
      // self-validation or a slice, so these bits never leave zero. Tying
      // them lets synthesis drop their flops.
      for (int i = 0; i < NUM_SLOTS; i++) begin
        runs_q[i][KIND_VALIDATE].first[EVT_NUM_W-1:TAG_W] <= '0;
        runs_q[i][KIND_SELF].flags[RUN_LOST] <= 1'b0;
        runs_q[i][KIND_SELF].flags[RUN_NO_EPOCH] <= 1'b0;
        runs_q[i][KIND_SLICE].flags[RUN_LOST] <= 1'b0;
        runs_q[i][KIND_SLICE].flags[RUN_NO_EPOCH] <= 1'b0;
      end
    end
  end

  // Slot payload, qualified by used_q
  always_ff @(posedge clk) begin
    if (alloc_valid_i) begin
      info_q[tail_idx]      <= alloc_info_i;
      lanes_q[tail_idx]     <= alloc_lanes_i;
      epoch_num_q[tail_idx] <= alloc_epoch_num_i;
      hold_q[tail_idx]      <= alloc_hold_i;
    end
  end

  assign full_o         = full;
  assign head_o         = head_q;
  assign tail_o         = tail_q;
  assign used_o         = used_q;
  assign run_only_o     = run_only_q;
  assign started_o      = started_q;
  assign ne_back_o      = ne_back_q;
  assign rejected_o     = rejected_q;
  assign nonempty_o     = nonempty_q;
  assign runs_o         = runs_q;
  assign info_o         = info_q;
  assign lanes_o        = lanes_q;
  assign epoch_num_o    = epoch_num_q;
  assign hold_o         = hold_q;
  assign reject_taken_o = reject_taken;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= ptr_t'(NUM_SLOTS));

  a_no_alloc_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(full && (alloc_valid_i || run_new_slot)));

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) slot_done_i |-> started_q[head_idx]);

  a_ne_on_broadcast_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ne_capture |-> (used_q[ne_slot] && !ne_back_q[ne_slot] && !run_only_q[ne_slot]));

  // Broadcasts and skips since each slot was placed
  logic [NUM_SLOTS-1:0] sent_q;
  logic [NUM_SLOTS-1:0] skipped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q    <= '0;
      skipped_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        sent_q[tail_idx]    <= 1'b0;
        skipped_q[tail_idx] <= 1'b0;
      end
      if (bcast_valid_i) begin
        sent_q[bcast_slot_i] <= 1'b1;
      end
      if (skip_valid_i) begin
        skipped_q[skip_slot_i] <= 1'b1;
      end
    end
  end

  a_skipped_never_sent :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_valid_i |-> !skipped_q[bcast_slot_i]);

  a_skip_unsent_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
    skip_valid_i |-> (used_q[skip_slot_i] && !run_only_q[skip_slot_i] && rejected_q[skip_slot_i] &&
                      !ne_back_q[skip_slot_i] && !sent_q[skip_slot_i] && !started_q[skip_slot_i]));

  a_reject_on_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
    reject_valid_i |-> (used_q[reject_slot_i] || started_q[reject_slot_i]) &&
                       !run_only_q[reject_slot_i]);

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_reject_assert
    a_started_never_rejected :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        rejected_q[i]
    ) |-> $past(
        !started_q[i] && !(slot_start_i && (head_idx == SLOT_W'(i)))
    ));
  end

  // A broadcast never passes an older slot that still needs one. It arrives
  // here one cycle after it fired, and the head cannot pass the slot in that
  // cycle, because the slot has not been started. A skipped slot needs none.
  a_bcast_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bcast_valid_i && (bcast_slot_i != head_idx)) |->
    (run_only_q[bcast_slot_i-1'b1] || sent_q[bcast_slot_i-1'b1] ||
     skipped_q[bcast_slot_i-1'b1]));

  a_bcast_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcast_valid_i |-> (used_q[bcast_slot_i] && !run_only_q[bcast_slot_i]));

  // The tied run bits above hold only while requests keep to these widths
  a_run_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_valid_i |-> ((run_kind_i == KIND_VALIDATE) ? (run_first_i[EVT_NUM_W-1:TAG_W] == '0) :
                     (!run_flags_i[RUN_LOST] && !run_flags_i[RUN_NO_EPOCH])));
`endif

endmodule
