// Match core and readout queue of one source
//
// Checked hits go into the shared match core, and its copier fills the readout
// queue. The parent formats each copied hit into its own word type and hands
// it back on hit_word_i, and we close every broadcast with a marker word that
// carries the slot and the overflow loss count.
module mel_source_readout
  import mel_pkg::*;
#(
    parameter type payload_t = logic [15:0],
    parameter type rq_t = rq_word_t,
    parameter int unsigned DEPTH = DC_DEPTH
) (
    input  logic     clk,
    input  logic     rst_n,
    input  tsx_t     now_i,
    input  logic     wr_valid_i,
    input  logic     wr_drop_i,
    input  payload_t wr_payload_i,
    input  tsx_t     wr_t_i,
    input  logic     wr_epoch_i,
    input  bcast_t   bcast_i,
    input  horizon_t horizon_i,
    input  release_t release_i,
    output logic     ne_o,
    output logic     credit_o,
    output payload_t hit_payload_o,
    output ts_t      hit_t_o,
    output logic     hit_epoch_o,
    input  word_t    hit_word_i,
    output rq_t      rq_word_o,
    output logic     rq_valid_o,
    input  logic     rq_pop_i,
    input  logic     late_i,
    input  logic     masked_i,
    input  logic     hot_i,
    input  logic     hot_set_i,
    input  logic     no_epoch_i,
    output src_evt_t evt_o
);

  localparam int unsigned RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int unsigned CORE_CNT_W = $clog2(DEPTH + 1);

  // Match core
  logic                  cp_valid;
  logic                  cp_ready;
  logic                  cp_marker;
  logic [    SLOT_W-1:0] cp_slot;
  logic [LOSS_CNT_W-1:0] cp_loss;
  logic                  core_stored;
  logic                  core_overflow;
  logic                  core_expired;
  // verilator lint_off UNUSEDSIGNAL
  // The stored pulse already holds the full flag
  logic                  core_full;
  // verilator lint_on UNUSEDSIGNAL
  logic [CORE_CNT_W-1:0] core_used;

  mel_match_buffer #(
      .payload_t(payload_t),
      .DEPTH    (DEPTH)
  ) u_match_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (now_i),
      .wr_valid_i  (wr_valid_i),
      .wr_drop_i   (wr_drop_i),
      .wr_payload_i(wr_payload_i),
      .wr_t_i      (wr_t_i),
      .wr_epoch_i  (wr_epoch_i),
      .wr_stored_o (core_stored),
      .bcast_i     (bcast_i),
      .horizon_i   (horizon_i),
      .release_i   (release_i),
      .ne_o        (ne_o),
      .credit_o    (credit_o),
      .cp_valid_o  (cp_valid),
      .cp_ready_i  (cp_ready),
      .cp_marker_o (cp_marker),
      .cp_slot_o   (cp_slot),
      .cp_payload_o(hit_payload_o),
      .cp_t_o      (hit_t_o),
      .cp_epoch_o  (hit_epoch_o),
      .cp_loss_o   (cp_loss),
      .overflow_o  (core_overflow),
      .expired_o   (core_expired),
      .full_o      (core_full),
      .used_o      (core_used)
  );

  // Hit word or marker
  rq_t rq_push_word;

  always_comb begin
    rq_push_word        = '0;
    rq_push_word.marker = cp_marker;
    rq_push_word.slot   = cp_slot;
    if (cp_marker) begin
      rq_push_word.word = WORD_W'(cp_loss);
    end else begin
      rq_push_word.word = hit_word_i;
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
  // A write counts as accepted only when the core stores it, so a hit or
  // cluster that finds the buffer full counts as overflow alone.
  always_comb begin
    evt_o          = '0;
    evt_o.accepted = core_stored;
    evt_o.overflow = core_overflow;
    evt_o.expired  = core_expired;
    evt_o.late     = late_i;
    evt_o.masked   = masked_i;
    evt_o.no_epoch = no_epoch_i;
    evt_o.hot      = hot_i;
    evt_o.hot_set  = hot_set_i;
  end

`ifndef SYNTHESIS
  logic                 cp_stall;
  logic [$bits(rq_t):0] cp_bus;
  logic                 rq_stall;
  logic [$bits(rq_t):0] rq_bus;

  assign cp_stall = cp_valid && !cp_ready;
  assign cp_bus   = {cp_valid, rq_push_word};
  assign rq_stall = rq_valid_o && !rq_pop_i;
  assign rq_bus   = {rq_valid_o, rq_word_o};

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
  assert property (@(posedge clk) disable iff (!rst_n) core_used <= CORE_CNT_W'(DEPTH));

  // Every write is counted exactly once, as stored or as overflow
  a_write_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |=> (core_overflow != $past(
      core_stored
  )));
`endif

endmodule
