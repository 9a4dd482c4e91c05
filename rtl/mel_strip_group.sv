// Strip group of 32 strips
//
// Strips pass the same capture, mask and late stages as pixel hits and then
// build clusters in the cluster table. Closed clusters, and strips that found
// the table full, share the single write port of the match core, and the
// core's copier fills the readout queue with strip words. The unmasked prompt
// bits are ORed into the strip OR for self-validation.
module mel_strip_group
  import mel_pkg::*;
#(
    parameter int unsigned SRC_ID = NUM_DC_MAX,
    parameter type hit_t = strip_hit_t,
    parameter type rq_t = rq_word_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           strip_valid_i,
    output logic                           strip_ready_o,
    input  hit_t                           strip_hit_i,
    input  logic       [STRIPS_PER_SG-1:0] strip_prompt_i,
    output logic                           prompt_o,
    // verilator lint_off UNUSEDSIGNAL
    // The strip path needs now, the current index and the per-epoch timestamps.
    input  time_info_t                     time_info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  src_cfg_t                       src_cfg_i,
    input  bcast_t                         bcast_i,
    input  horizon_t                       horizon_i,
    input  release_t                       release_i,
    output logic                           ne_o,
    output logic                           credit_o,
    output rq_t                            rq_word_o,
    output logic                           rq_valid_o,
    input  logic                           rq_pop_i,
    input  mask_req_t                      mask_req_i,
    output mask_rsp_t                      mask_rsp_o,
    output src_evt_t                       evt_o
);

  localparam int unsigned MASK_WORDS = STRIPS_PER_SG / MASK_WORD_W;
  localparam int unsigned RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int unsigned CORE_CNT_W = $clog2(SG_DEPTH + 1);
  localparam int unsigned CHECK_DELAY = 3;

  // Every strip in the three input stages may still turn into a drop, so the
  // bus is held off unless the drop queue has room for all of them plus one.
  localparam int unsigned DROP_DEPTH = 4;
  localparam int unsigned DROP_CNT_W = $clog2(DROP_DEPTH + 1);

  typedef struct packed {
    logic [STRIP_IDX_W-1:0] first;
    logic [STRIP_IDX_W-1:0] last;
    logic [TOT_W-1:0]       tot;
  } sg_payload_t;

  typedef struct packed {
    logic [STRIP_IDX_W-1:0] strip;
    tsx_t                   t_x;
    logic                   epoch;
    logic [TOT_W-1:0]       tot;
  } strip_drop_t;

  // Current tick
  tsx_t now_q;
  logic cur_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q     <= '0;
      cur_idx_q <= 1'b0;
    end else begin
      now_q     <= time_info_i.now;
      cur_idx_q <= time_info_i.cur_idx;
    end
  end

  // Release, registered like the core's copy
  release_t release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= release_i;
    end
  end

  // Mask bus
  logic                                                          mask_sel_q;
  logic                                                          mask_write_q;
  logic                                                          mask_bank_q;
  logic      [MASK_WADDR_W-1:0]                                  mask_waddr_q;
  logic      [ MASK_WORD_W-1:0]                                  mask_data_q;
  logic      [             1:0][MASK_WORDS-1:0][MASK_WORD_W-1:0] mask_q;
  mask_rsp_t                                                     mask_rsp_q;
  logic                                                          mask_in_range;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_sel_q <= 1'b0;
    end else begin
      mask_sel_q <= mask_req_i.valid && (mask_req_i.src == SRC_W'(SRC_ID));
    end
  end

  always_ff @(posedge clk) begin
    if (mask_req_i.valid && (mask_req_i.src == SRC_W'(SRC_ID))) begin
      mask_write_q <= mask_req_i.write;
      mask_bank_q  <= mask_req_i.bank;
      mask_waddr_q <= mask_req_i.waddr;
      mask_data_q  <= mask_req_i.data;
    end
  end

  // Word addresses past the two strip words read as zero and ignore writes
  assign mask_in_range = (mask_waddr_q < MASK_WADDR_W'(MASK_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q     <= '0;
      mask_rsp_q <= '0;
    end else begin
      mask_rsp_q <= '0;
      if (mask_sel_q && mask_write_q && mask_in_range) begin
        mask_q[mask_bank_q][mask_waddr_q[0]] <= mask_data_q;
      end

      // The released bank becomes the shadow and starts as a copy of the
      // active one, as the configuration banks do. Mask writes are refused
      // while the shadow is locked, so none can meet this copy.
      if (release_i.valid) begin
        mask_q[release_i.idx] <= mask_q[!release_i.idx];
      end
      if (mask_sel_q && !mask_write_q) begin
        mask_rsp_q.valid <= 1'b1;
        if (mask_in_range) begin
          mask_rsp_q.data <= mask_q[mask_bank_q][mask_waddr_q[0]];
        end
      end
    end
  end

  assign mask_rsp_o = mask_rsp_q;

  // Prompt OR
  logic [STRIPS_PER_SG-1:0] prompt_masked_q;
  logic                     prompt_q;
  logic [STRIPS_PER_SG-1:0] prompt_mask_bits;

  assign prompt_mask_bits = mask_q[cur_idx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_masked_q <= '0;
      prompt_q        <= 1'b0;
    end else begin
      prompt_masked_q <= strip_prompt_i & ~prompt_mask_bits;
      prompt_q        <= |prompt_masked_q;
    end
  end

  assign prompt_o = prompt_q;

  // Strip handshake
  logic                  ready_en_q;
  logic                  strip_accept;
  logic [DROP_CNT_W-1:0] drop_count;
  logic [DROP_CNT_W-1:0] in_flight;
  logic                  in_valid_q;
  logic                  check_valid_q;
  logic                  table_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  assign in_flight = DROP_CNT_W'(in_valid_q) + DROP_CNT_W'(check_valid_q) +
      DROP_CNT_W'(table_valid_q);
  assign strip_ready_o = ready_en_q && ((drop_count + in_flight) < DROP_CNT_W'(DROP_DEPTH));
  assign strip_accept = strip_valid_i && strip_ready_o;

  // Capture stage
  hit_t in_hit_q;
  tsx_t in_lead_now_q;
  ts_t  in_lead_ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= strip_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (strip_accept) begin
      in_hit_q      <= strip_hit_i;
      in_lead_now_q <= time_info_i.now;
      in_lead_ts_q  <= time_info_i.ts[strip_hit_i.epoch_idx];
    end
  end

  // Mask and age stage
  logic [STRIPS_PER_SG-1:0] in_mask_bits;
  ts_t                      in_age;
  logic [        DFE_W-1:0] in_dfe;

  // time_info leads by one tick, so adding the complement of T subtracts that
  // tick as well and gives the age at the handshake in one adder.
  assign in_mask_bits = mask_q[in_hit_q.epoch_idx];
  assign in_age       = in_lead_ts_q + ~in_hit_q.t;
  assign in_dfe       = src_cfg_i.dfe[in_hit_q.epoch_idx];

  logic [STRIP_IDX_W-1:0] check_strip_q;
  logic [      TOT_W-1:0] check_tot_q;
  logic                   check_epoch_q;
  ts_t                    check_age_q;
  tsx_t                   check_lead_now_q;
  tsx_t                   check_close_base_q;
  logic [      DFE_W-1:0] check_dfe_q;
  logic                   check_masked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= in_valid_q;
    end
  end

  // The close tick T_x + D_fe + CLUSTER_CLOSE is split as (now + D_fe + 3) - age
  // so that each stage has one adder.
  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      check_strip_q      <= in_hit_q.strip;
      check_tot_q        <= in_hit_q.tot;
      check_epoch_q      <= in_hit_q.epoch_idx;
      check_age_q        <= in_age;
      check_lead_now_q   <= in_lead_now_q;
      check_close_base_q <= in_lead_now_q + TSX_W'(in_dfe) + TSX_W'(CLUSTER_CLOSE - TIME_LEAD);
      check_dfe_q        <= in_dfe;
      check_masked_q     <= in_mask_bits[in_hit_q.strip];
    end
  end

  // Late check and time extension
  logic check_live;
  logic check_late;
  tsx_t check_t_x;
  tsx_t check_close;

  assign check_live  = src_cfg_i.live[check_epoch_q];
  assign check_late  = check_age_q > TS_W'(check_dfe_q);
  assign check_t_x   = check_lead_now_q + ~TSX_W'(check_age_q);
  assign check_close = check_close_base_q - TSX_W'(check_age_q);

  logic                   table_pass_q;
  logic                   table_late_q;
  logic                   table_masked_q;
  logic                   table_no_epoch_q;
  logic [STRIP_IDX_W-1:0] table_strip_q;
  logic [      TOT_W-1:0] table_tot_q;
  logic                   table_epoch_q;
  tsx_t                   table_t_x_q;
  tsx_t                   table_close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q    <= 1'b0;
      table_pass_q     <= 1'b0;
      table_late_q     <= 1'b0;
      table_masked_q   <= 1'b0;
      table_no_epoch_q <= 1'b0;
    end else begin
      table_valid_q    <= check_valid_q;
      table_no_epoch_q <= check_valid_q && !check_live;
      table_masked_q   <= check_valid_q && check_live && check_masked_q;
      table_late_q     <= check_valid_q && check_live && !check_masked_q && check_late;
      table_pass_q     <= check_valid_q && check_live && !check_masked_q && !check_late;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_q) begin
      table_strip_q <= check_strip_q;
      table_tot_q   <= check_tot_q;
      table_epoch_q <= check_epoch_q;
      table_t_x_q   <= check_t_x;
      table_close_q <= check_close;
    end
  end

  // A strip of an epoch index that is being released this cycle is discarded
  // as having no epoch, because its cluster would outlive the release.
  logic table_squash;
  logic table_in_valid;

  assign table_squash   = table_pass_q && release_q.valid && (release_q.idx == table_epoch_q);
  assign table_in_valid = table_pass_q && !table_squash;

  // Cluster table
  logic                   table_drop;
  logic                   drain_valid;
  logic [STRIP_IDX_W-1:0] drain_first;
  logic [STRIP_IDX_W-1:0] drain_last;
  tsx_t                   drain_t_x;
  logic                   drain_epoch;
  logic [      TOT_W-1:0] drain_tot;

  mel_cluster_table #(
      .SIZE(CLUSTER_TABLE_SIZE)
  ) u_cluster_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .now_i      (now_q),
      .release_i  (release_q),
      .in_valid_i (table_in_valid),
      .in_strip_i (table_strip_q),
      .in_t_i     (table_t_x_q),
      .in_epoch_i (table_epoch_q),
      .in_tot_i   (table_tot_q),
      .in_close_i (table_close_q),
      .drop_o     (table_drop),
      .out_valid_o(drain_valid),
      .out_first_o(drain_first),
      .out_last_o (drain_last),
      .out_t_o    (drain_t_x),
      .out_epoch_o(drain_epoch),
      .out_tot_o  (drain_tot)
  );

  // Drop queue
  strip_drop_t drop_push;
  strip_drop_t drop_head;
  logic        drop_push_ready;
  logic        drop_valid;
  logic        drop_pop;

  always_comb begin
    drop_push       = '0;
    drop_push.strip = table_strip_q;
    drop_push.t_x   = table_t_x_q;
    drop_push.epoch = table_epoch_q;
    drop_push.tot   = table_tot_q;
  end

  mel_fifo #(
      .T    (strip_drop_t),
      .DEPTH(DROP_DEPTH)
  ) u_drop_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(table_drop),
      .wr_ready_o(drop_push_ready),
      .wr_data_i (drop_push),
      .rd_valid_o(drop_valid),
      .rd_ready_i(drop_pop),
      .rd_data_o (drop_head),
      .count_o   (drop_count)
  );

  // Core write port
  // Closing clusters go first because the last cluster of a tick has the
  // tighter deadline. A drop of a released epoch index leaves the queue unwritten.
  logic        drain_squash;
  logic        drop_squash;
  logic        core_wr_valid;
  logic        core_wr_drop;
  sg_payload_t core_wr_payload;
  tsx_t        core_wr_t_x;
  logic        core_wr_epoch;

  assign drain_squash = release_q.valid && (release_q.idx == drain_epoch);
  assign drop_squash  = release_q.valid && (release_q.idx == drop_head.epoch);
  assign drop_pop     = drop_valid && !drain_valid;

  always_comb begin
    core_wr_valid   = 1'b0;
    core_wr_drop    = 1'b0;
    core_wr_payload = '0;
    core_wr_t_x     = '0;
    core_wr_epoch   = 1'b0;
    if (drain_valid) begin
      core_wr_valid         = !drain_squash;
      core_wr_payload.first = drain_first;
      core_wr_payload.last  = drain_last;
      core_wr_payload.tot   = drain_tot;
      core_wr_t_x           = drain_t_x;
      core_wr_epoch         = drain_epoch;
    end else if (drop_valid) begin
      core_wr_valid         = !drop_squash;
      core_wr_drop          = 1'b1;
      core_wr_payload.first = drop_head.strip;
      core_wr_payload.last  = drop_head.strip;
      core_wr_payload.tot   = drop_head.tot;
      core_wr_t_x           = drop_head.t_x;
      core_wr_epoch         = drop_head.epoch;
    end
  end

  // Match core
  logic                         cp_valid;
  logic                         cp_ready;
  logic                         cp_marker;
  logic        [    SLOT_W-1:0] cp_slot;
  sg_payload_t                  cp_payload;
  ts_t                          cp_t;
  logic                         cp_epoch;
  logic        [LOSS_CNT_W-1:0] cp_loss;
  logic                         core_overflow;
  logic                         core_expired;
  logic        [CORE_CNT_W-1:0] core_used;

  mel_match_buffer #(
      .payload_t(sg_payload_t),
      .DEPTH    (SG_DEPTH)
  ) u_match_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid_i  (core_wr_valid),
      .wr_drop_i   (core_wr_drop),
      .wr_payload_i(core_wr_payload),
      .wr_t_i      (core_wr_t_x),
      .wr_epoch_i  (core_wr_epoch),
      .bcast_i     (bcast_i),
      .horizon_i   (horizon_i),
      .release_i   (release_i),
      .ne_o        (ne_o),
      .credit_o    (credit_o),
      .cp_valid_o  (cp_valid),
      .cp_ready_i  (cp_ready),
      .cp_marker_o (cp_marker),
      .cp_slot_o   (cp_slot),
      .cp_payload_o(cp_payload),
      .cp_t_o      (cp_t),
      .cp_epoch_o  (cp_epoch),
      .cp_loss_o   (cp_loss),
      .overflow_o  (core_overflow),
      .expired_o   (core_expired),
      .used_o      (core_used)
  );

  // Readout word formatting
  strip_word_t strip_word;
  rq_t         rq_push_word;

  always_comb begin
    strip_word           = '0;
    strip_word.wtype     = WT_STRIP;
    strip_word.src       = SRC_W'(SRC_ID);
    strip_word.first     = cp_payload.first;
    strip_word.last      = cp_payload.last;
    strip_word.epoch_idx = cp_epoch;
    strip_word.tot       = cp_payload.tot;
    strip_word.t         = cp_t;

    rq_push_word         = '0;
    rq_push_word.marker  = cp_marker;
    rq_push_word.slot    = cp_slot;
    if (cp_marker) begin
      rq_push_word.word = WORD_W'(cp_loss);
    end else begin
      rq_push_word.word = strip_word;
    end
  end

  // Readout queue
  logic [RQ_CNT_W-1:0] rq_count;

  mel_fifo #(
      .T    (rq_t),
      .DEPTH(RQ_DEPTH)
  ) u_readout_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(cp_valid),
      .wr_ready_o(cp_ready),
      .wr_data_i (rq_push_word),
      .rd_valid_o(rq_valid_o),
      .rd_ready_i(rq_pop_i),
      .rd_data_o (rq_word_o),
      .count_o   (rq_count)
  );

  // Monitor events
  always_comb begin
    evt_o          = '0;
    evt_o.accepted = table_in_valid;
    evt_o.overflow = core_overflow;
    evt_o.expired  = core_expired;
    evt_o.late     = table_late_q;
    evt_o.masked   = table_masked_q;
    evt_o.no_epoch = table_no_epoch_q || table_squash;
  end

`ifndef SYNTHESIS
  initial
    assert (TIME_LEAD == 1)
    else $fatal(1, "mel_strip_group expects time_info to lead by one tick");

  logic                   strip_stall;
  logic [ $bits(hit_t):0] strip_bus;
  logic [            3:0] outcome;
  logic                   cp_stall;
  logic [  $bits(rq_t):0] cp_bus;
  logic                   rq_stall;
  logic [  $bits(rq_t):0] rq_bus;
  logic                   mask_read;
  logic [CHECK_DELAY-1:0] accept_history_q;
  logic                   accept_seen;
  tsx_t                   table_age;
  tsx_t                   table_dfe;

  assign strip_stall = strip_valid_i && !strip_ready_o;
  assign strip_bus   = {strip_valid_i, strip_hit_i};
  assign accept_seen = accept_history_q[CHECK_DELAY-1];
  assign outcome     = {evt_o.accepted, evt_o.late, evt_o.masked, evt_o.no_epoch};
  assign cp_stall    = cp_valid && !cp_ready;
  assign cp_bus      = {cp_valid, rq_push_word};
  assign rq_stall    = rq_valid_o && !rq_pop_i;
  assign rq_bus      = {rq_valid_o, rq_word_o};
  assign mask_read   = mask_req_i.valid && !mask_req_i.write && (mask_req_i.src == SRC_W'(SRC_ID));
  assign table_age   = now_q - table_t_x_q;
  assign table_dfe   = TSX_W'(src_cfg_i.dfe[table_epoch_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[CHECK_DELAY-2:0], strip_accept};
    end
  end

  // Strip bus
  a_strip_hold :
  assert property (@(posedge clk) disable iff (!rst_n) strip_stall |=> $stable(strip_bus));

  // Every accepted strip gets exactly one outcome
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(outcome));

  a_outcome_per_strip :
  assert property (@(posedge clk) disable iff (!rst_n) strip_accept |-> ##CHECK_DELAY outcome != '0);

  a_outcome_needs_strip :
  assert property (@(posedge clk) disable iff (!rst_n) (outcome != '0) |-> accept_seen);

  // Accepted strips were stamped before the handshake and are not late
  a_strip_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_in_valid |-> (table_age >= TSX_W'(CHECK_DELAY)) &&
      (table_age <= table_dfe + TSX_W'(CHECK_DELAY)));

  a_close_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_in_valid |-> table_close_q == table_t_x_q + table_dfe + TSX_W'(CLUSTER_CLOSE));

  // Drop queue
  a_drop_room :
  assert property (@(posedge clk) disable iff (!rst_n) table_drop |-> drop_push_ready);

  // Copier and readout queue
  a_cp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cp_stall |=> $stable(cp_bus));

  a_rq_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rq_count == RQ_CNT_W'(RQ_DEPTH)) && !rq_pop_i |-> !(cp_valid && cp_ready));

  a_rq_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) rq_pop_i |-> rq_valid_o);

  a_rq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rq_stall |=> $stable(rq_bus));

  a_core_used :
  assert property (@(posedge clk) disable iff (!rst_n) core_used <= CORE_CNT_W'(SG_DEPTH));

  // Prompt pulses need a pin pulse two cycles earlier
  a_prompt_source :
  assert property (@(posedge clk) disable iff (!rst_n) prompt_o |-> $past(|strip_prompt_i, 2));

  // Mask readback answers exactly two cycles after an addressed read
  a_mask_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) mask_rsp_o.valid == $past(mask_read, 2));

  a_mask_rsp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_rsp_o.valid |-> mask_rsp_o.data == '0);
`endif

endmodule
