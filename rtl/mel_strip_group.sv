// Strip group of 32 strips
//
// Strips pass the same input checks as pixel hits and then build clusters in
// the cluster table. Closed clusters, and strips that found the table full,
// share the single write port of the match core, and the core's copier fills
// the readout queue with strip words. The unmasked prompt bits are ORed into
// the strip OR for self-validation.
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
    input  time_info_t                     time_info_i,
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

  // Every strip in the three input stages may still turn into a drop, so the
  // bus is held off unless the drop queue has room for all of them plus one.
  localparam int unsigned DROP_DEPTH = 4;
  localparam int unsigned DROP_CNT_W = $clog2(DROP_DEPTH + 1);
  localparam int unsigned RELEASED_W = $clog2(CLUSTER_TABLE_SIZE + 1);
  localparam int unsigned BACKLOG_W = RELEASED_W + 1;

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

  // Mask banks
  logic [1:0][STRIPS_PER_SG-1:0] mask_bank;

  mel_bus_banks #(
      .SRC_ID   (SRC_ID),
      .WORDS    (STRIPS_PER_SG / MASK_WORD_W),
      .WORD_BITS(MASK_WORD_W)
  ) u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_req_i(mask_req_i),
      .mask_rsp_o(mask_rsp_o),
      .release_i (release_i),
      .bank_o    (mask_bank)
  );

  // Prompt OR
  logic [STRIPS_PER_SG-1:0] prompt_masked_q;
  logic                     prompt_q;
  logic [STRIPS_PER_SG-1:0] prompt_mask_bits;

  assign prompt_mask_bits = mask_bank[cur_idx_q];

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
  logic [           1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  assign strip_ready_o = ready_en_q &&
      ((drop_count + DROP_CNT_W'(in_flight)) < DROP_CNT_W'(DROP_DEPTH));
  assign strip_accept = strip_valid_i && strip_ready_o;

  // Input checks
  logic                    table_pass_q;
  logic                    table_late_q;
  logic                    table_masked_q;
  logic                    table_no_epoch_q;
  logic  [STRIP_IDX_W-1:0] table_strip_q;
  logic  [      TOT_W-1:0] table_tot_q;
  logic                    table_epoch_q;
  tsx_t                    table_t_x_q;
  tsx_t                    table_close_q;
  // verilator lint_off UNUSEDSIGNAL
  // Strips are never masked automatically and carry no fine code.
  logic                    table_hot_q;
  logic                    check_pass;
  logic                    check_epoch;
  fine_t                   table_fine_q;
  // verilator lint_on UNUSEDSIGNAL

  mel_source_check #(
      .MASK_BITS (STRIPS_PER_SG),
      .CLOSE_TICK(1'b1)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .hit_valid_i  (strip_accept),
      .hit_index_i  (strip_hit_i.strip),
      .hit_epoch_i  (strip_hit_i.epoch_idx),
      .hit_t_i      (strip_hit_i.t),
      .hit_tot_i    (strip_hit_i.tot),
      .hit_fine_i   ('0),
      .offset_i     ('0),
      .time_info_i  (time_info_i),
      .src_cfg_i    (src_cfg_i),
      .mask_i       (mask_bank),
      .check_hot_i  (1'b0),
      .check_pass_o (check_pass),
      .check_epoch_o(check_epoch),
      .in_flight_o  (in_flight),
      .pass_o       (table_pass_q),
      .late_o       (table_late_q),
      .masked_o     (table_masked_q),
      .hot_o        (table_hot_q),
      .no_epoch_o   (table_no_epoch_q),
      .index_o      (table_strip_q),
      .tot_o        (table_tot_q),
      .epoch_o      (table_epoch_q),
      .t_x_o        (table_t_x_q),
      .fine_o       (table_fine_q),
      .close_o      (table_close_q)
  );

  // Release squash
  release_t release_q;
  logic     table_squash;
  logic     table_in_valid;

  mel_release_squash u_release (
      .clk      (clk),
      .rst_n    (rst_n),
      .release_i(release_i),
      .pass_i   (table_pass_q),
      .epoch_i  (table_epoch_q),
      .release_o(release_q),
      .valid_o  (table_in_valid),
      .squash_o (table_squash)
  );

  // Cluster table
  logic                   table_drop;
  logic [ RELEASED_W-1:0] table_released;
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
      .released_o (table_released),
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
  // tighter deadline. A drop of the epoch index released in this cycle is
  // still written, so the core counts it as overflow, and the release keeps
  // the core from opening a drop record for it.
  logic        drain_squash;
  logic        core_wr_valid;
  logic        core_wr_drop;
  sg_payload_t core_wr_payload;
  tsx_t        core_wr_t_x;
  logic        core_wr_epoch;

  assign drain_squash = release_q.valid && (release_q.idx == drain_epoch);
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
      core_wr_valid         = 1'b1;
      core_wr_drop          = 1'b1;
      core_wr_payload.first = drop_head.strip;
      core_wr_payload.last  = drop_head.strip;
      core_wr_payload.tot   = drop_head.tot;
      core_wr_t_x           = drop_head.t_x;
      core_wr_epoch         = drop_head.epoch;
    end
  end

  // Match core and readout queue
  src_evt_t    readout_evt;
  sg_payload_t cp_payload;
  ts_t         cp_t;
  logic        cp_epoch;
  strip_word_t strip_word;

  mel_source_readout #(
      .payload_t(sg_payload_t),
      .rq_t     (rq_t),
      .DEPTH    (SG_DEPTH)
  ) u_readout (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_i        (now_q),
      .wr_valid_i   (core_wr_valid),
      .wr_drop_i    (core_wr_drop),
      .wr_payload_i (core_wr_payload),
      .wr_t_i       (core_wr_t_x),
      .wr_epoch_i   (core_wr_epoch),
      .bcast_i      (bcast_i),
      .horizon_i    (horizon_i),
      .release_i    (release_i),
      .ne_o         (ne_o),
      .credit_o     (credit_o),
      .hit_payload_o(cp_payload),
      .hit_t_o      (cp_t),
      .hit_epoch_o  (cp_epoch),
      .hit_word_i   (strip_word),
      .rq_word_o    (rq_word_o),
      .rq_valid_o   (rq_valid_o),
      .rq_pop_i     (rq_pop_i),
      .late_i       (table_late_q),
      .masked_i     (table_masked_q),
      .hot_i        (1'b0),
      .hot_set_i    (1'b0),
      .no_epoch_i   (table_no_epoch_q || table_squash),
      .evt_o        (readout_evt)
  );

  // Release drops
  // Clusters that a release takes from the cluster table or the drain
  // register never reach the core, so we count them as expired here. They
  // are reported in cycles in which the core reports no expiry.
  logic [BACKLOG_W-1:0] release_backlog_q;
  logic [  BACKLOG_W:0] release_backlog_sum;
  logic                 release_report;

  assign release_report = (release_backlog_q != '0) && !readout_evt.expired;
  assign release_backlog_sum = {1'b0, release_backlog_q} + (BACKLOG_W + 1)'(table_released) +
      (BACKLOG_W + 1)'(drain_valid && drain_squash) - (BACKLOG_W + 1)'(release_report);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_backlog_q <= '0;
    end else begin
      release_backlog_q <= release_backlog_sum[BACKLOG_W-1:0];
    end
  end

  always_comb begin
    evt_o         = readout_evt;
    evt_o.expired = readout_evt.expired || release_report;
  end

  // Strip word
  always_comb begin
    strip_word           = '0;
    strip_word.wtype     = WT_STRIP;
    strip_word.src       = SRC_W'(SRC_ID);
    strip_word.first     = cp_payload.first;
    strip_word.last      = cp_payload.last;
    strip_word.epoch_idx = cp_epoch;
    strip_word.tot       = cp_payload.tot;
    strip_word.t         = cp_t;
  end

`ifndef SYNTHESIS
  logic                  strip_stall;
  logic [$bits(hit_t):0] strip_bus;

  assign strip_stall = strip_valid_i && !strip_ready_o;
  assign strip_bus   = {strip_valid_i, strip_hit_i};

  // Strip bus
  a_strip_hold :
  assert property (@(posedge clk) disable iff (!rst_n) strip_stall |=> $stable(strip_bus));

  // Release backlog
  a_release_backlog_room :
  assert property (@(posedge clk) disable iff (!rst_n) !release_backlog_sum[BACKLOG_W]);

  // Drop queue
  a_drop_room :
  assert property (@(posedge clk) disable iff (!rst_n) table_drop |-> drop_push_ready);

  // Prompt pulses need a pin pulse two cycles earlier
  a_prompt_source :
  assert property (@(posedge clk) disable iff (!rst_n) prompt_o |-> $past(|strip_prompt_i, 2));
`endif

endmodule
