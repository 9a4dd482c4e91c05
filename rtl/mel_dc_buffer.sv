// Double-column buffer
//
// Hits leave the column bus at most every other cycle and pass three
// registered stages: capture, mask and age lookup, then the late check and the
// extension of T to the internal timeline. Hits that survive are written to
// the shared match core, and its copier fills the readout queue with pixel
// words and one marker per broadcast.
module mel_dc_buffer
  import mel_pkg::*;
#(
    parameter int unsigned SRC_ID = 0,
    parameter type hit_t = col_hit_t,
    parameter type rq_t = rq_word_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       col_valid_i,
    output logic       col_ready_o,
    input  hit_t       col_hit_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only now and the per-epoch timestamps are needed on the hit path.
    input  time_info_t time_info_i,
    // verilator lint_on UNUSEDSIGNAL
    input  src_cfg_t   src_cfg_i,
    input  bcast_t     bcast_i,
    input  horizon_t   horizon_i,
    input  release_t   release_i,
    output logic       ne_o,
    output logic       credit_o,
    output rq_t        rq_word_o,
    output logic       rq_valid_o,
    input  logic       rq_pop_i,
    input  mask_req_t  mask_req_i,
    output mask_rsp_t  mask_rsp_o,
    output src_evt_t   evt_o
);

  localparam int unsigned MASK_WORDS = PIXELS_PER_DC / MASK_WORD_W;
  localparam int unsigned RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int unsigned CORE_CNT_W = $clog2(DC_DEPTH + 1);
  localparam int unsigned WRITE_DELAY = 3;

  typedef struct packed {
    logic [PIX_ADDR_W-1:0] addr;
    logic [TOT_W-1:0]      tot;
  } dc_payload_t;

  // Column handshake
  logic col_ready_q;
  logic col_accept;

  assign col_accept  = col_valid_i && col_ready_q;
  assign col_ready_o = col_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_ready_q <= 1'b0;
    end else begin
      col_ready_q <= !col_accept;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q     <= '0;
      mask_rsp_q <= '0;
    end else begin
      mask_rsp_q <= '0;
      if (mask_sel_q && mask_write_q) begin
        mask_q[mask_bank_q][mask_waddr_q] <= mask_data_q;
      end

      // The released bank becomes the shadow and starts as a copy of the
      // active one, as the configuration banks do. Mask writes are refused
      // while the shadow is locked, so none can meet this copy.
      if (release_i.valid) begin
        mask_q[release_i.idx] <= mask_q[!release_i.idx];
      end
      if (mask_sel_q && !mask_write_q) begin
        mask_rsp_q.valid <= 1'b1;
        mask_rsp_q.data  <= mask_q[mask_bank_q][mask_waddr_q];
      end
    end
  end

  assign mask_rsp_o = mask_rsp_q;

  // Release, registered like the core's copy
  release_t release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= release_i;
    end
  end

  // Capture stage
  logic in_valid_q;
  hit_t in_hit_q;
  tsx_t in_lead_now_q;
  ts_t  in_lead_ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= col_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (col_accept) begin
      in_hit_q      <= col_hit_i;
      in_lead_now_q <= time_info_i.now;
      in_lead_ts_q  <= time_info_i.ts[col_hit_i.epoch_idx];
    end
  end

  // Mask and age stage
  logic [PIXELS_PER_DC-1:0] in_mask_bits;
  ts_t                      in_age;

  // time_info leads by one tick, so adding the complement of T subtracts that
  // tick as well and gives the age at the handshake in one adder.
  assign in_mask_bits = mask_q[in_hit_q.epoch_idx];
  assign in_age       = in_lead_ts_q + ~in_hit_q.t;

  logic                    check_valid_q;
  dc_payload_t             check_payload_q;
  logic                    check_epoch_q;
  ts_t                     check_age_q;
  tsx_t                    check_lead_now_q;
  logic        [DFE_W-1:0] check_dfe_q;
  logic                    check_masked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      check_payload_q.addr <= in_hit_q.addr;
      check_payload_q.tot  <= in_hit_q.tot;
      check_epoch_q        <= in_hit_q.epoch_idx;
      check_age_q          <= in_age;
      check_lead_now_q     <= in_lead_now_q;
      check_dfe_q          <= src_cfg_i.dfe[in_hit_q.epoch_idx];
      check_masked_q       <= in_mask_bits[in_hit_q.addr];
    end
  end

  // Late check and time extension
  logic check_live;
  logic check_late;
  tsx_t check_t_x;

  assign check_live = src_cfg_i.live[check_epoch_q];
  assign check_late = check_age_q > TS_W'(check_dfe_q);
  assign check_t_x  = check_lead_now_q + ~TSX_W'(check_age_q);

  logic        write_pass_q;
  logic        write_late_q;
  logic        write_masked_q;
  logic        write_no_epoch_q;
  dc_payload_t write_payload_q;
  logic        write_epoch_q;
  tsx_t        write_t_x_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pass_q     <= 1'b0;
      write_late_q     <= 1'b0;
      write_masked_q   <= 1'b0;
      write_no_epoch_q <= 1'b0;
    end else begin
      write_no_epoch_q <= check_valid_q && !check_live;
      write_masked_q   <= check_valid_q && check_live && check_masked_q;
      write_late_q     <= check_valid_q && check_live && !check_masked_q && check_late;
      write_pass_q     <= check_valid_q && check_live && !check_masked_q && !check_late;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_q) begin
      write_payload_q <= check_payload_q;
      write_epoch_q   <= check_epoch_q;
      write_t_x_q     <= check_t_x;
    end
  end

  // A hit of an epoch index that is being released this cycle would land in
  // the core after its release, so we discard it as having no epoch.
  logic write_squash;
  logic core_wr_valid;

  assign write_squash  = write_pass_q && release_q.valid && (release_q.idx == write_epoch_q);
  assign core_wr_valid = write_pass_q && !write_squash;

  // Match core
  logic                         cp_valid;
  logic                         cp_ready;
  logic                         cp_marker;
  logic        [    SLOT_W-1:0] cp_slot;
  dc_payload_t                  cp_payload;
  ts_t                          cp_t;
  logic                         cp_epoch;
  logic        [LOSS_CNT_W-1:0] cp_loss;
  logic                         core_overflow;
  logic                         core_expired;
  logic        [CORE_CNT_W-1:0] core_used;

  mel_match_buffer #(
      .payload_t(dc_payload_t),
      .DEPTH    (DC_DEPTH)
  ) u_match_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid_i  (core_wr_valid),
      .wr_drop_i   (1'b0),
      .wr_payload_i(write_payload_q),
      .wr_t_i      (write_t_x_q),
      .wr_epoch_i  (write_epoch_q),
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
  pixel_word_t pixel_word;
  rq_t         rq_push_word;

  always_comb begin
    pixel_word           = '0;
    pixel_word.wtype     = WT_PIXEL;
    pixel_word.src       = SRC_W'(SRC_ID);
    pixel_word.addr      = cp_payload.addr;
    pixel_word.epoch_idx = cp_epoch;
    pixel_word.tot       = cp_payload.tot;
    pixel_word.t         = cp_t;

    rq_push_word         = '0;
    rq_push_word.marker  = cp_marker;
    rq_push_word.slot    = cp_slot;
    if (cp_marker) begin
      rq_push_word.word = WORD_W'(cp_loss);
    end else begin
      rq_push_word.word = pixel_word;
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
    evt_o.accepted = core_wr_valid;
    evt_o.overflow = core_overflow;
    evt_o.expired  = core_expired;
    evt_o.late     = write_late_q;
    evt_o.masked   = write_masked_q;
    evt_o.no_epoch = write_no_epoch_q || write_squash;
  end

`ifndef SYNTHESIS
  initial
    assert (TIME_LEAD == 1)
    else $fatal(1, "mel_dc_buffer expects time_info to lead by one tick");

  logic                   col_stall;
  logic [ $bits(hit_t):0] col_bus;
  logic [            3:0] outcome;
  logic                   cp_stall;
  logic [  $bits(rq_t):0] cp_bus;
  logic                   rq_stall;
  logic [  $bits(rq_t):0] rq_bus;
  logic                   mask_read;
  logic [WRITE_DELAY-1:0] accept_history_q;
  logic                   accept_seen;
  tsx_t                   write_age;

  assign col_stall   = col_valid_i && !col_ready_o;
  assign col_bus     = {col_valid_i, col_hit_i};
  assign accept_seen = accept_history_q[WRITE_DELAY-1];
  assign outcome     = {evt_o.accepted, evt_o.late, evt_o.masked, evt_o.no_epoch};
  assign cp_stall    = cp_valid && !cp_ready;
  assign cp_bus      = {cp_valid, rq_push_word};
  assign rq_stall    = rq_valid_o && !rq_pop_i;
  assign rq_bus      = {rq_valid_o, rq_word_o};
  assign mask_read   = mask_req_i.valid && !mask_req_i.write && (mask_req_i.src == SRC_W'(SRC_ID));
  assign write_age   = time_info_i.now - write_t_x_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[WRITE_DELAY-2:0], col_accept};
    end
  end

  // Column bus
  a_col_hold :
  assert property (@(posedge clk) disable iff (!rst_n) col_stall |=> $stable(col_bus));

  a_col_rate :
  assert property (@(posedge clk) disable iff (!rst_n) col_accept |=> !col_ready_o);

  // Every accepted hit gets exactly one outcome
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(outcome));

  a_outcome_per_hit :
  assert property (@(posedge clk) disable iff (!rst_n) col_accept |-> ##WRITE_DELAY outcome != '0);

  a_outcome_needs_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (outcome != '0) |-> accept_seen);

  // Written hits were stamped before the handshake and are not late
  a_write_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_wr_valid |-> (write_age >= TSX_W'(WRITE_DELAY + TIME_LEAD)) &&
      (write_age <= TSX_W'(src_cfg_i.dfe[write_epoch_q]) + TSX_W'(WRITE_DELAY + TIME_LEAD)));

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
  assert property (@(posedge clk) disable iff (!rst_n) core_used <= CORE_CNT_W'(DC_DEPTH));

  // Mask readback answers exactly two cycles after an addressed read
  a_mask_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) mask_rsp_o.valid == $past(mask_read, 2));

  a_mask_rsp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_rsp_o.valid |-> mask_rsp_o.data == '0);
`endif

endmodule
