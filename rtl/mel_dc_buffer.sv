// Double-column buffer
//
// Hits leave the column bus at most every other cycle and pass the shared
// input checks: capture, mask, offset, hot bit and age lookup, then the
// no-epoch, mask, hot and late checks and the extension of T to the internal
// timeline, corrected by the region offset when the epoch has FINE_EN set.
// Hits that survive are counted toward their pixel's rate, are written to the
// match core, and its copier fills the readout queue with pixel words and one
// marker per broadcast.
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
    input  time_info_t time_info_i,
    input  src_cfg_t   src_cfg_i,
    input  bcast_t     bcast_i,
    input  horizon_t   horizon_i,
    input  release_t   release_i,
    input  hot_tick_t  hot_tick_i,
    output logic       ne_o,
    output logic       credit_o,
    output rq_t        rq_word_o,
    output logic       rq_valid_o,
    input  logic       rq_pop_i,
    input  mask_req_t  mask_req_i,
    output mask_rsp_t  mask_rsp_o,
    output src_evt_t   evt_o
);

  typedef struct packed {
    logic [PIX_ADDR_W-1:0] addr;
    logic [TOT_W-1:0]      tot;
    fine_t                 fine;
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

  // Mask banks
  logic      [1:0][PIXELS_PER_DC-1:0] mask_bank;
  mask_rsp_t                          mask_rsp;

  mel_bus_banks #(
      .SRC_ID   (SRC_ID),
      .WORDS    (PIXELS_PER_DC / MASK_WORD_W),
      .WORD_BITS(MASK_WORD_W)
  ) u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_req_i(mask_req_i),
      .mask_rsp_o(mask_rsp),
      .release_i (release_i),
      .bank_o    (mask_bank)
  );

  // Region offsets
  offset_t   [1:0][REGIONS_PER_DC-1:0] offset_bank;
  mask_rsp_t                           offset_rsp;

  mel_bus_banks #(
      .SRC_ID       (SRC_ID),
      .WORDS        (REGIONS_PER_DC),
      .WORD_BITS    (OFFSET_W),
      .OFFSET_ACCESS(1'b1)
  ) u_offsets (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_req_i(mask_req_i),
      .mask_rsp_o(offset_rsp),
      .release_i (release_i),
      .bank_o    (offset_bank)
  );

  // Hot pixels
  // A hit is read with its configured mask, and the check stage's outcome
  // comes back to decide whether it counts.
  logic      check_hot;
  logic      check_pass;
  logic      check_epoch;
  logic      write_hot_set_q;
  mask_rsp_t hot_rsp;

  mel_hot_pixels #(
      .SRC_ID(SRC_ID),
      .PIXELS(PIXELS_PER_DC)
  ) u_hot (
      .clk          (clk),
      .rst_n        (rst_n),
      .hot_tick_i   (hot_tick_i),
      .hit_valid_i  (col_accept),
      .hit_index_i  (col_hit_i.addr),
      .check_hot_o  (check_hot),
      .check_pass_i (check_pass),
      .check_epoch_i(check_epoch),
      .release_i    (release_i),
      .hot_set_o    (write_hot_set_q),
      .mask_req_i   (mask_req_i),
      .mask_rsp_o   (hot_rsp)
  );

  // A request addresses one of the mask, hot and offset banks, so at most one
  // response is valid and the idle ones are zero.
  assign mask_rsp_o = mask_rsp | hot_rsp | offset_rsp;

  // Input checks
  logic                   write_pass_q;
  logic                   write_late_q;
  logic                   write_masked_q;
  logic                   write_hot_q;
  logic                   write_no_epoch_q;
  logic  [PIX_ADDR_W-1:0] write_addr_q;
  logic  [     TOT_W-1:0] write_tot_q;
  logic                   write_epoch_q;
  tsx_t                   write_t_x_q;
  fine_t                  write_fine_q;
  // verilator lint_off UNUSEDSIGNAL
  // Pixels need neither the cluster close tick nor the stage count.
  logic  [           1:0] check_in_flight;
  tsx_t                   check_close;
  // verilator lint_on UNUSEDSIGNAL

  mel_source_check #(
      .MASK_BITS (PIXELS_PER_DC),
      .CLOSE_TICK(1'b0),
      .FINE_TIME (1'b1)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .hit_valid_i  (col_accept),
      .hit_index_i  (col_hit_i.addr),
      .hit_epoch_i  (col_hit_i.epoch_idx),
      .hit_t_i      (col_hit_i.t),
      .hit_tot_i    (col_hit_i.tot),
      .hit_fine_i   (col_hit_i.fine),
      .offset_i     (offset_bank),
      .time_info_i  (time_info_i),
      .src_cfg_i    (src_cfg_i),
      .mask_i       (mask_bank),
      .check_hot_i  (check_hot),
      .check_pass_o (check_pass),
      .check_epoch_o(check_epoch),
      .in_flight_o  (check_in_flight),
      .pass_o       (write_pass_q),
      .late_o       (write_late_q),
      .masked_o     (write_masked_q),
      .hot_o        (write_hot_q),
      .no_epoch_o   (write_no_epoch_q),
      .index_o      (write_addr_q),
      .tot_o        (write_tot_q),
      .epoch_o      (write_epoch_q),
      .t_x_o        (write_t_x_q),
      .fine_o       (write_fine_q),
      .close_o      (check_close)
  );

  // Release squash
  // verilator lint_off UNUSEDSIGNAL
  // Pixels use the registered release only inside the squash.
  release_t release_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     write_squash;
  logic     core_wr_valid;

  mel_release_squash u_release (
      .clk      (clk),
      .rst_n    (rst_n),
      .release_i(release_i),
      .pass_i   (write_pass_q),
      .epoch_i  (write_epoch_q),
      .release_o(release_q),
      .valid_o  (core_wr_valid),
      .squash_o (write_squash)
  );

  // Match core and readout queue
  dc_payload_t write_payload;
  dc_payload_t cp_payload;
  ts_t         cp_t;
  logic        cp_epoch;
  pixel_word_t pixel_word;

  assign write_payload.addr = write_addr_q;
  assign write_payload.tot  = write_tot_q;
  assign write_payload.fine = write_fine_q;

  mel_source_readout #(
      .payload_t(dc_payload_t),
      .rq_t     (rq_t),
      .DEPTH    (DC_DEPTH)
  ) u_readout (
      .clk          (clk),
      .rst_n        (rst_n),
      .now_i        (time_info_i.now),
      .wr_valid_i   (core_wr_valid),
      .wr_drop_i    (1'b0),
      .wr_payload_i (write_payload),
      .wr_t_i       (write_t_x_q),
      .wr_epoch_i   (write_epoch_q),
      .bcast_i      (bcast_i),
      .horizon_i    (horizon_i),
      .release_i    (release_i),
      .ne_o         (ne_o),
      .credit_o     (credit_o),
      .hit_payload_o(cp_payload),
      .hit_t_o      (cp_t),
      .hit_epoch_o  (cp_epoch),
      .hit_word_i   (pixel_word),
      .rq_word_o    (rq_word_o),
      .rq_valid_o   (rq_valid_o),
      .rq_pop_i     (rq_pop_i),
      .late_i       (write_late_q),
      .masked_i     (write_masked_q),
      .hot_i        (write_hot_q),
      .hot_set_i    (write_hot_set_q),
      .no_epoch_i   (write_no_epoch_q || write_squash),
      .evt_o        (evt_o)
  );

  // Pixel word
  always_comb begin
    pixel_word           = '0;
    pixel_word.wtype     = WT_PIXEL;
    pixel_word.src       = SRC_W'(SRC_ID);
    pixel_word.addr      = cp_payload.addr;
    pixel_word.epoch_idx = cp_epoch;
    pixel_word.fine      = cp_payload.fine;
    pixel_word.tot       = cp_payload.tot;
    pixel_word.t         = cp_t;
  end

`ifndef SYNTHESIS
  logic                  col_stall;
  logic [$bits(hit_t):0] col_bus;

  assign col_stall = col_valid_i && !col_ready_o;
  assign col_bus   = {col_valid_i, col_hit_i};

  // Column bus
  a_col_hold :
  assert property (@(posedge clk) disable iff (!rst_n) col_stall |=> $stable(col_bus));

  a_col_rate :
  assert property (@(posedge clk) disable iff (!rst_n) col_accept |=> !col_ready_o);

  // A hit read as hot never reaches the match core write
  a_hot_never_stored :
  assert property (@(posedge clk) disable iff (!rst_n) core_wr_valid |-> !$past(check_hot));

  a_hot_discard :
  assert property (@(posedge clk) disable iff (!rst_n) write_hot_q |-> !write_pass_q);

  // A hot set comes with its own hit's core write
  a_hot_set_stored :
  assert property (@(posedge clk) disable iff (!rst_n) write_hot_set_q |-> core_wr_valid);

  a_hot_events :
  assert property (@(posedge clk) disable iff (!rst_n) !(evt_o.hot && evt_o.hot_set));

  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mask_rsp.valid, hot_rsp.valid, offset_rsp.valid}
  ));

  // Corrected time at the core write
  // Each accepted hit is followed beside the input checks, and its time is
  // formed from the column bus and the banks as the rule states it.
  localparam int unsigned FINE_TIME_W = TSX_W + FINE_W;

  logic                      follow_in_q;
  logic                      follow_check_q;
  ts_t                       follow_t_q;
  fine_t                     follow_fine_q;
  logic    [   REGION_W-1:0] follow_region_q;
  logic                      follow_epoch_q;
  tsx_t                      follow_now_q;
  ts_t                       follow_ts_q;
  offset_t                   follow_offset;
  logic    [FINE_TIME_W-1:0] follow_raw;
  logic    [FINE_TIME_W-1:0] follow_expect;
  logic    [FINE_TIME_W-1:0] check_expect_q;
  logic    [FINE_TIME_W-1:0] write_expect_q;
  logic    [FINE_TIME_W-1:0] check_raw_q;
  logic    [FINE_TIME_W-1:0] write_raw_q;
  ts_t                       check_raw_age_q;
  ts_t                       write_raw_age_q;
  logic    [      DFE_W-1:0] check_dfe_q;
  logic    [      DFE_W-1:0] write_dfe_q;
  logic                      check_fine_en_q;
  logic                      write_fine_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_in_q    <= 1'b0;
      follow_check_q <= 1'b0;
    end else begin
      follow_in_q    <= col_accept;
      follow_check_q <= follow_in_q;
    end
  end

  // The time fields lead by one tick, so the acceptance tick is now - 1 and
  // the raw age at the handshake is ts - 1 - T.
  assign follow_offset = src_cfg_i.fine_en[follow_epoch_q] ?
      offset_bank[follow_epoch_q][follow_region_q] : '0;
  assign follow_raw = {follow_now_q - TSX_W'(ts_t'(follow_ts_q - follow_t_q)), follow_fine_q};
  assign follow_expect = follow_raw - FINE_TIME_W'(follow_offset);

  always_ff @(posedge clk) begin
    if (col_accept) begin
      follow_t_q      <= col_hit_i.t;
      follow_fine_q   <= col_hit_i.fine;
      follow_region_q <= col_hit_i.addr[PIX_ADDR_W-1-:REGION_W];
      follow_epoch_q  <= col_hit_i.epoch_idx;
      follow_now_q    <= time_info_i.now;
      follow_ts_q     <= time_info_i.ts[col_hit_i.epoch_idx];
    end
    if (follow_in_q) begin
      check_expect_q  <= follow_expect;
      check_raw_q     <= follow_raw;
      check_raw_age_q <= follow_ts_q - follow_t_q - 1'b1;
      check_dfe_q     <= src_cfg_i.dfe[follow_epoch_q];
      check_fine_en_q <= src_cfg_i.fine_en[follow_epoch_q];
    end
    if (follow_check_q) begin
      write_expect_q  <= check_expect_q;
      write_raw_q     <= check_raw_q;
      write_raw_age_q <= check_raw_age_q;
      write_dfe_q     <= check_dfe_q;
      write_fine_en_q <= check_fine_en_q;
    end
  end

  a_core_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_wr_valid |-> {write_t_x_q, write_fine_q} == write_expect_q &&
      write_payload.fine == write_expect_q[FINE_W-1:0]);

  a_late_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_late_q |-> write_raw_age_q > TS_W'(write_dfe_q));

  a_pass_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_pass_q |-> write_raw_age_q <= TS_W'(write_dfe_q));

  a_fine_en_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_pass_q && !write_fine_en_q |->
      {write_t_x_q, write_fine_q} == write_raw_q);
`endif

endmodule
