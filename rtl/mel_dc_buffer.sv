// Double-column buffer
//
// Hits leave the column bus at most every other cycle and pass the shared
// input checks: capture, mask, hot bit and age lookup, then the no-epoch,
// mask, hot and late checks and the extension of T to the internal timeline.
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

  mel_source_mask #(
      .SRC_ID   (SRC_ID),
      .MASK_BITS(PIXELS_PER_DC)
  ) u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .mask_req_i(mask_req_i),
      .mask_rsp_o(mask_rsp),
      .release_i (release_i),
      .bank_o    (mask_bank)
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

  // A request addresses either the mask banks or the hot bank, so at most one
  // response is valid and the idle one is zero.
  assign mask_rsp_o = mask_rsp | hot_rsp;

  // Input checks
  logic                  write_pass_q;
  logic                  write_late_q;
  logic                  write_masked_q;
  logic                  write_hot_q;
  logic                  write_no_epoch_q;
  logic [PIX_ADDR_W-1:0] write_addr_q;
  logic [     TOT_W-1:0] write_tot_q;
  logic                  write_epoch_q;
  tsx_t                  write_t_x_q;
  // verilator lint_off UNUSEDSIGNAL
  // Pixels need neither the cluster close tick nor the stage count.
  logic [           1:0] check_in_flight;
  tsx_t                  check_close;
  // verilator lint_on UNUSEDSIGNAL

  mel_source_check #(
      .MASK_BITS (PIXELS_PER_DC),
      .CLOSE_TICK(1'b0)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .hit_valid_i  (col_accept),
      .hit_index_i  (col_hit_i.addr),
      .hit_epoch_i  (col_hit_i.epoch_idx),
      .hit_t_i      (col_hit_i.t),
      .hit_tot_i    (col_hit_i.tot),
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

  mel_source_readout #(
      .payload_t(dc_payload_t),
      .rq_t     (rq_t),
      .DEPTH    (DC_DEPTH)
  ) u_readout (
      .clk          (clk),
      .rst_n        (rst_n),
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
  assert property (@(posedge clk) disable iff (!rst_n) !(mask_rsp.valid && hot_rsp.valid));
`endif

endmodule
