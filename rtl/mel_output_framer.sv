// Output framer: word stream to striped 64b/66b lanes
//
// We pick one word per cycle from the builder, the monitor's service frames
// or a register-read response, switching only between events and frames, and
// write it into a four-word group. Blocks leave the group in order, each to
// the next active lane in the round once that lane has room, and words that a
// block still needs are padded with fillers when nothing is waiting.
// Alignment rounds go in on group boundaries after reset, periodically and on
// a lane-count change, and each lane scrambles and holds its own blocks.
module mel_output_framer
  import mel_pkg::*;
#(
    parameter type evt_t = evt_word_t,
    parameter type svc_t = svc_word_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Only the service defer limit is used here, the rest of the struct is
    // read by other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  evt_t                               evt_i,
    input  logic                               evt_valid_i,
    output logic                               evt_ready_o,
    input  logic                               slot_ready_i,
    input  svc_t                               svc_i,
    input  logic                               svc_valid_i,
    output logic                               svc_ready_o,
    input  word_t                              rd_i,
    input  logic                               rd_valid_i,
    output logic                               rd_ready_o,
    input  logic  [NUM_LANES-1:0]              lane_strobe_i,
    output logic  [NUM_LANES-1:0][BLOCK_W-1:0] lane_block_o
);

  localparam int unsigned GROUP_WORDS = 4;
  localparam int unsigned PAYLOAD_W = BLOCK_W - 2;
  localparam int unsigned ROUND_CNT_W = $clog2(ALIGN_PERIOD_BLOCKS);
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned DEFER_W = 16;

  // Periodic alignment is due this many rounds after the last one. The margin
  // covers the rest of the current group and one more group that the word
  // stage may already have started.
  localparam int unsigned ALIGN_DUE_ROUNDS = ALIGN_PERIOD_BLOCKS - 8;

  typedef enum logic [1:0] {
    SEL_NONE = 2'd0,
    SEL_EVT  = 2'd1,
    SEL_SVC  = 2'd2
  } sel_e;

  // Stream state
  sel_e                    sel_q;
  logic                    change_q;
  logic  [     LANE_W-1:0] change_lanes_q;
  logic  [    DEFER_W-1:0] svc_wait_q;

  // Group
  word_t [GROUP_WORDS-1:0] slot_word_q;
  logic  [GROUP_WORDS-1:0] slot_valid_q;
  logic  [GROUP_WORDS-1:0] slot_real_q;
  logic  [            1:0] wpos_q;
  logic  [            1:0] blk_q;

  // Striping and alignment
  logic  [     LANE_W-1:0] lanes_m1_q;
  logic  [     LANE_W-1:0] ptr_q;
  logic  [ROUND_CNT_W-1:0] rounds_q;
  logic                    align_due_q;
  logic                    round_active_q;
  logic  [     LANE_W-1:0] round_lane_q;
  logic  [     LANE_W-1:0] round_last_q;
  logic  [     LANE_W-1:0] round_lanes_q;
  logic  [      SEQ_W-1:0] seq_q;

  // Lanes
  logic  [  NUM_LANES-1:0] lane_room;
  logic  [  NUM_LANES-1:0] lane_push;
  logic  [    BLOCK_W-1:0] push_block;

  // Block formation
  logic                    formable;
  logic                    data_go;
  logic                    ctrl_go;
  logic                    round_start;
  logic                    round_done;
  logic                    round_wrap;
  logic  [  PAYLOAD_W-1:0] data_payload;
  logic  [  PAYLOAD_W-1:0] align_payload;

  // Word selection
  logic                    at_boundary;
  logic                    ctrl_hold;
  logic                    can_write;
  logic                    svc_overdue;
  logic                    pick_rd;
  logic                    pick_svc;
  logic                    pick_evt;
  logic                    lane_change;
  logic                    change_start;
  logic                    evt_take;
  logic                    svc_take;
  logic                    rd_take;
  logic                    real_write;
  logic                    fill;
  logic                    slot_write;
  word_t                   word_in;

  assign at_boundary = (sel_q == SEL_NONE);
  assign ctrl_hold   = align_due_q || change_q || round_active_q;
  assign can_write   = !slot_valid_q[wpos_q] && !(ctrl_hold && (wpos_q == 2'd0));
  assign svc_overdue = (svc_wait_q > cfg_i.glb.svc_max_defer);
  assign lane_change = evt_i.sop && evt_i.lanes_valid && (evt_i.lanes_m1 != lanes_m1_q);

  // Boundary priority
  always_comb begin
    pick_rd  = 1'b0;
    pick_svc = 1'b0;
    pick_evt = 1'b0;
    if (at_boundary && can_write) begin
      if (rd_valid_i) begin
        pick_rd = 1'b1;
      end else if (svc_valid_i && svc_overdue) begin
        pick_svc = 1'b1;
      end else if (evt_valid_i) begin
        pick_evt = 1'b1;
      end else if (svc_valid_i && !slot_ready_i) begin
        pick_svc = 1'b1;
      end
    end
  end

  assign change_start = pick_evt && lane_change;
  assign evt_take     = evt_valid_i && can_write &&
                        ((sel_q == SEL_EVT && !change_q) || (pick_evt && !lane_change));
  assign svc_take = svc_valid_i && can_write && ((sel_q == SEL_SVC) || pick_svc);
  assign rd_take = pick_rd;
  assign real_write = evt_take || svc_take || rd_take;

  assign evt_ready_o = evt_take;
  assign svc_ready_o = svc_take;
  assign rd_ready_o = rd_take;

  always_comb begin
    word_in = rd_i;
    if (evt_take) begin
      word_in = evt_i.word;
    end else if (svc_take) begin
      word_in = svc_i.word;
    end
  end

  // Stream state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q          <= SEL_NONE;
      change_q       <= 1'b0;
      change_lanes_q <= '0;
    end else begin
      if (evt_take) begin
        sel_q <= evt_i.eop ? SEL_NONE : SEL_EVT;
      end else if (svc_take) begin
        sel_q <= svc_i.eof ? SEL_NONE : SEL_SVC;
      end else if (change_start) begin
        sel_q <= SEL_EVT;
      end

      if (change_start) begin
        change_q       <= 1'b1;
        change_lanes_q <= evt_i.lanes_m1;
      end else if (round_done && change_q) begin
        change_q <= 1'b0;
      end
    end
  end

  // Service frame wait, counted while its head is offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_wait_q <= '0;
    end else if (svc_valid_i && (sel_q != SEL_SVC) && !svc_take) begin
      if (svc_wait_q != '1) begin
        svc_wait_q <= svc_wait_q + 1'b1;
      end
    end else begin
      svc_wait_q <= '0;
    end
  end

  // Block formation
  assign formable = slot_valid_q[blk_q] && slot_valid_q[blk_q+2'd1];
  assign data_go = formable && lane_room[ptr_q];
  assign ctrl_go = round_active_q && lane_room[round_lane_q];

  assign round_start = !round_active_q && (align_due_q || change_q) && (slot_valid_q == '0);
  assign round_done = ctrl_go && (round_lane_q == round_last_q);
  assign round_wrap = data_go && (ptr_q == lanes_m1_q);

  // Filler when a block waits on a word that is not coming
  assign fill = !real_write && (wpos_q != 2'd0) && !slot_valid_q[wpos_q] && !formable &&
                lane_room[ptr_q] && (slot_real_q[wpos_q-2'd1] || change_q || align_due_q);

  assign slot_write = real_write || fill;

  always_comb begin
    case (blk_q)
      2'd0:    data_payload = {slot_word_q[1][15:0], slot_word_q[0]};
      2'd1:    data_payload = {slot_word_q[2][31:0], slot_word_q[1][47:16]};
      default: data_payload = {slot_word_q[3], slot_word_q[2][47:32]};
    endcase
  end

  assign align_payload = {24'd0, seq_q, 6'd0, round_lanes_q, 6'd0, round_lane_q, BT_ALIGN};

  always_comb begin
    if (round_active_q) begin
      push_block = {align_payload, SYNC_HDR_CTRL};
    end else begin
      push_block = {data_payload, SYNC_HDR_DATA};
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_push[l] = (data_go && (ptr_q == LANE_W'(l))) ||
                     (ctrl_go && (round_lane_q == LANE_W'(l)));
    end
  end

  // Group slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_real_q  <= '0;
      wpos_q       <= '0;
      blk_q        <= '0;
    end else begin
      if (slot_write) begin
        slot_valid_q[wpos_q] <= 1'b1;
        slot_real_q[wpos_q]  <= real_write;
        wpos_q               <= wpos_q + 2'd1;
      end

      if (data_go) begin
        case (blk_q)
          2'd0: slot_valid_q[0] <= 1'b0;
          2'd1: slot_valid_q[1] <= 1'b0;
          default: begin
            slot_valid_q[2] <= 1'b0;
            slot_valid_q[3] <= 1'b0;
          end
        endcase
        blk_q <= (blk_q == 2'd2) ? 2'd0 : blk_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      slot_word_q[wpos_q] <= fill ? '0 : word_in;
    end
  end

  // Striping and alignment rounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_m1_q     <= '0;
      ptr_q          <= '0;
      rounds_q       <= '0;
      align_due_q    <= 1'b1;
      round_active_q <= 1'b0;
      round_lane_q   <= '0;
      round_last_q   <= '0;
      round_lanes_q  <= '0;
      seq_q          <= '0;
    end else begin
      if (data_go) begin
        ptr_q <= round_wrap ? '0 : ptr_q + 1'b1;
      end

      if (round_wrap) begin
        rounds_q <= rounds_q + 1'b1;
        if (rounds_q == ROUND_CNT_W'(ALIGN_DUE_ROUNDS - 1)) begin
          align_due_q <= 1'b1;
        end
      end

      if (round_start) begin
        round_active_q <= 1'b1;
        round_lane_q   <= '0;
        if (change_q) begin
          round_lanes_q <= change_lanes_q;
          round_last_q  <= (change_lanes_q > lanes_m1_q) ? change_lanes_q : lanes_m1_q;
        end else begin
          round_lanes_q <= lanes_m1_q;
          round_last_q  <= lanes_m1_q;
        end
      end

      if (ctrl_go) begin
        round_lane_q <= round_lane_q + 1'b1;
      end

      if (round_done) begin
        round_active_q <= 1'b0;
        lanes_m1_q     <= round_lanes_q;
        ptr_q          <= '0;
        rounds_q       <= '0;
        align_due_q    <= 1'b0;
        seq_q          <= seq_q + 1'b1;
      end
    end
  end

  // Lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    mel_framer_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_i      (lane_push[l]),
        .push_block_i(push_block),
        .room_o      (lane_room[l]),
        .strobe_i    (lane_strobe_i[l]),
        .block_o     (lane_block_o[l])
    );
  end

`ifndef SYNTHESIS
  a_ctrl_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_go |-> (slot_valid_q == '0) && (wpos_q == 2'd0));

  a_one_block_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(data_go && round_active_q));

  a_write_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_write |-> !slot_valid_q[wpos_q]);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {evt_take, svc_take, rd_take, fill}
  ));

  a_event_starts_with_sop :
  assert property (@(posedge clk) disable iff (!rst_n) (at_boundary && evt_take) |-> evt_i.sop);

  a_frame_yields_to_events :
  assert property (@(posedge clk) disable iff (!rst_n)
    (at_boundary && svc_take && !svc_overdue) |-> !evt_valid_i && !slot_ready_i);

  a_frame_starts_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n) (at_boundary && svc_take) |-> svc_i.sof);

  a_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (evt_valid_i && !evt_ready_o) |=> evt_valid_i && $stable(
      evt_i
  ));

  a_svc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (svc_valid_i && !svc_ready_o) |=> svc_valid_i && $stable(
      svc_i
  ));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_valid_i && !rd_ready_o) |=> rd_valid_i && $stable(
      rd_i
  ));

  a_lanes_change_at_round :
  assert property (@(posedge clk) disable iff (!rst_n) (lanes_m1_q != $past(
      lanes_m1_q
  )) |-> $past(
      round_done
  ));

  a_push_only_active_lane :
  assert property (@(posedge clk) disable iff (!rst_n) data_go |-> ptr_q <= lanes_m1_q);

  a_align_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    rounds_q < ROUND_CNT_W'(ALIGN_PERIOD_BLOCKS - 2));
`endif

endmodule
