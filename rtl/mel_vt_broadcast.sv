// Broadcast of the validation table
//
// The slot at the broadcast pointer runs through a four-stage pipeline that
// checks whether every window it claims is complete and its hold has ended. It
// fires once it is complete, the spacing since the last broadcast has run out
// and every source held a credit in the cycle before. Run-only slots and
// rejected slots are stepped over at once. Each source hands a credit back
// whenever a match vector leaves its queue. A slot with a far window start is
// complete whatever its compares read, because they wrap once the slot has
// waited 2^17 ticks.
module mel_vt_broadcast
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC       = NUM_SRC_MAX,
    // verilator lint_off VARHIDDEN
    parameter int unsigned NUM_SLOTS     = mel_pkg::NUM_SLOTS,  // hides the package count
    parameter int unsigned SLOT_W        = $clog2(NUM_SLOTS),
    parameter int unsigned MATCH_Q_DEPTH = mel_pkg::MATCH_Q_DEPTH,
    // verilator lint_on VARHIDDEN
    parameter type         bcast_t       = mel_pkg::bcast_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  tsx_t                                now_i,
    input  logic      [          1:0][TS_W-1:0] base_i,
    input  tsx_t      [          1:0]           dfe_m_i,
    input  logic      [     SLOT_W:0]           head_i,
    input  logic      [     SLOT_W:0]           tail_i,
    input  logic      [NUM_SLOTS-1:0]           run_only_i,
    input  logic      [NUM_SLOTS-1:0]           rejected_i,
    input  slot_win_t [NUM_SLOTS-1:0]           win_i,
    input  tsx_t      [NUM_SLOTS-1:0]           hold_i,
    input  logic      [NUM_SLOTS-1:0][     1:0] far_i,
    input  logic      [  NUM_SRC-1:0]           credit_i,
    output bcast_t                              bcast_o,
    output logic                                skip_valid_o,
    output logic      [   SLOT_W-1:0]           skip_slot_o,
    output logic                                slot_ready_o
);

  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned CREDIT_W = $clog2(MATCH_Q_DEPTH + 1);
  localparam int unsigned BCAST_GAP = 4;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    slot_win_t         win;
    logic [1:0]        far_mark;
    tsx_t              hold;
  } bc_stage_t;

  bc_stage_t                             stage_a_q;
  bc_stage_t                             stage_b_q;
  bc_stage_t                             stage_c_q;
  bc_stage_t                             stage_d_q;
  tsx_t      [        1:0]               end_b_q;
  tsx_t      [        1:0]               due_c_q;
  logic                                  complete_d_q;
  ptr_t                                  bptr_q;
  logic      [ SLOT_W-1:0]               bptr_idx;
  logic                                  bcast_pending;
  logic                                  bptr_skip;
  logic                                  bcast_fire;
  logic      [        1:0]               gap_q;
  logic      [NUM_SRC-1:0][CREDIT_W-1:0] credit_q;
  logic      [NUM_SRC-1:0]               credit_nonzero;
  logic                                  credit_ok_q;
  bcast_t                                bcast_q;
  logic                                  skip_valid_q;
  logic      [ SLOT_W-1:0]               skip_slot_q;

  // Stage D's claim and far marks are left for the live ones at the fire, and
  // its hold end was already checked in stage C
  logic                                  unused_stage_claim;
  logic                                  unused_stage_far;
  logic                                  unused_stage_hold;
  assign unused_stage_claim = ^stage_d_q.win.claim;
  assign unused_stage_far = ^stage_d_q.far_mark;
  assign unused_stage_hold = ^stage_d_q.hold;

  assign bptr_idx = bptr_q[SLOT_W-1:0];
  assign bcast_pending = (bptr_q != tail_i);
  assign bptr_skip = bcast_pending && (run_only_i[bptr_idx] || rejected_i[bptr_idx]);
  assign bcast_fire    = stage_d_q.valid && complete_d_q && (stage_d_q.slot == bptr_idx) &&
                         (gap_q == '0) && credit_ok_q && !rejected_i[bptr_idx];

  // Completeness of stage C
  // A far mark is set 2^16 ticks after its window start, when the window is
  // long complete and the hold over, and stays until the slot is taken
  // again. It keeps both true once the compares below have wrapped.
  logic [1:0] window_done;
  logic       hold_done;

  for (genvar e = 0; e < 2; e++) begin : g_window_done
    assign window_done[e] = !stage_c_q.win.claim[e] || stage_c_q.far_mark[e] ||
                            !tsx_before(now_i, due_c_q[e]);
  end

  assign hold_done = (stage_c_q.far_mark != '0) || !tsx_before(now_i, stage_c_q.hold);

  // Completeness pipeline of the oldest slot not yet broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_a_q    <= '0;
      stage_b_q    <= '0;
      stage_c_q    <= '0;
      stage_d_q    <= '0;
      end_b_q      <= '0;
      due_c_q      <= '0;
      complete_d_q <= 1'b0;
    end else begin
      stage_a_q.valid <= bcast_pending && !bptr_skip && !bcast_fire;
      stage_a_q.slot <= bptr_idx;
      stage_a_q.win <= win_i[bptr_idx];
      stage_a_q.far_mark <= far_i[bptr_idx];
      stage_a_q.hold <= hold_i[bptr_idx];

      stage_b_q <= stage_a_q;
      stage_c_q <= stage_b_q;
      stage_d_q <= stage_c_q;
      for (int e = 0; e < 2; e++) begin
        end_b_q[e] <= stage_a_q.win.start[e] + tsx_t'(stage_a_q.win.width[e]);
        due_c_q[e] <= end_b_q[e] + dfe_m_i[e];
      end
      complete_d_q <= window_done[0] && window_done[1] && hold_done;

      if (bcast_fire || bptr_skip) begin
        stage_b_q.valid <= 1'b0;
        stage_c_q.valid <= 1'b0;
        stage_d_q.valid <= 1'b0;
      end
    end
  end

  // Broadcast pointer, spacing and output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bptr_q       <= '0;
      gap_q        <= '0;
      bcast_q      <= '0;
      skip_valid_q <= 1'b0;
      skip_slot_q  <= '0;
    end else begin
      bcast_q.valid <= 1'b0;
      skip_valid_q  <= 1'b0;
      if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      if (bcast_fire) begin
        bcast_q.valid <= 1'b1;
        bcast_q.slot  <= bptr_idx;
        // The claim is read from the slot at the fire, since a release can
        // drop it while the slot is in the pipeline
        for (int e = 0; e < 2; e++) begin
          bcast_q.win[e].claim    <= win_i[bptr_idx].claim[e];
          bcast_q.win[e].far_past <= far_i[bptr_idx][e];
          bcast_q.win[e].start <= stage_d_q.win.start[e];
          bcast_q.win[e].width <= stage_d_q.win.width[e];
          bcast_q.win[e].base  <= base_i[e];
        end
        bptr_q <= bptr_q + ptr_t'(1);
        gap_q  <= 2'(BCAST_GAP - 1);
      end else if (bptr_skip) begin
        bptr_q       <= bptr_q + ptr_t'(1);
        skip_valid_q <= rejected_i[bptr_idx];
        skip_slot_q  <= bptr_idx;
      end
    end
  end

  assign bcast_o      = bcast_q;
  assign skip_valid_o = skip_valid_q;
  assign skip_slot_o  = skip_slot_q;

  // Credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q    <= {NUM_SRC{CREDIT_W'(MATCH_Q_DEPTH)}};
      credit_ok_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        credit_q[s] <= credit_q[s] + CREDIT_W'(credit_i[s]) - CREDIT_W'(bcast_fire);
      end
      credit_ok_q <= &credit_nonzero;
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_credit
    assign credit_nonzero[s] = (credit_q[s] != '0);
  end

  // Ready slot for the framer
  //
  // The oldest unbroadcast slot counts once it is seen complete, and a slot
  // that is broadcast or skipped counts until the builder is done with it. The
  // framer holds service frames back on this, because the builder offers no
  // header while it drains between slots.
  logic slot_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready_q <= 1'b0;
    end else begin
      slot_ready_q <= (bptr_q != head_i) ||
                       (stage_d_q.valid && complete_d_q && (stage_d_q.slot == bptr_idx));
    end
  end

  assign slot_ready_o = slot_ready_q;

`ifndef SYNTHESIS
  logic       any_bcast_q;
  logic [2:0] since_bcast_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_bcast_q   <= 1'b0;
      since_bcast_q <= '1;
    end else begin
      if (bcast_q.valid) begin
        any_bcast_q   <= 1'b1;
        since_bcast_q <= 3'd1;
      end else if (since_bcast_q != '1) begin
        since_bcast_q <= since_bcast_q + 1'b1;
      end
    end
  end

  a_rejected_never_fired :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_fire |-> !rejected_i[bptr_idx]);

  a_bcast_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_fire |-> (&credit_nonzero));

  a_bcast_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bcast_q.valid && any_bcast_q) |-> (since_bcast_q >= 3'(BCAST_GAP)));

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_credit_assert
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit_q[s] <= CREDIT_W'(MATCH_Q_DEPTH));

    a_credit_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
      (bcast_fire && !credit_i[s]) |-> (credit_q[s] != '0));
  end

  a_far_slot_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_d_q.valid && (stage_d_q.far_mark != '0)) |-> complete_d_q);

  // A slot that was seen complete at the pointer stays complete until it
  // leaves, unless a bank under one of its claims changed in between
  logic [NUM_SLOTS-1:0] seen_complete_q;
  logic [          3:0] dfe_steady_q;
  tsx_t [          1:0] dfe_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_complete_q <= '0;
      dfe_steady_q    <= '0;
      dfe_prev_q      <= '0;
    end else begin
      dfe_prev_q <= dfe_m_i;
      if (dfe_m_i != dfe_prev_q) begin
        dfe_steady_q    <= '0;
        seen_complete_q <= '0;
      end else if (dfe_steady_q != 4'hf) begin
        dfe_steady_q <= dfe_steady_q + 1'b1;
      end
      if (stage_d_q.valid && complete_d_q && (dfe_steady_q >= 4'd4)) begin
        seen_complete_q[stage_d_q.slot] <= 1'b1;
      end
      if (bcast_fire || bptr_skip) begin
        seen_complete_q[bptr_idx] <= 1'b0;
      end
    end
  end

  a_complete_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_d_q.valid && seen_complete_q[stage_d_q.slot] && (dfe_steady_q >= 4'd4)) |->
    complete_d_q);

  a_bptr_between :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((bptr_q - head_i) <= ptr_t'(tail_i - head_i)) && ((tail_i - bptr_q) <= ptr_t'(tail_i - head_i)));
`endif

endmodule
