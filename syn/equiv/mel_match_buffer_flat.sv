// Match core with a vector payload for the equivalence check
//
// The core only stores and returns its payload, so a vector of the width of
// the DC buffer's or the strip group's payload stands for either. STRIPS
// picks the strip group's depth and payload from the package.
module mel_match_buffer_flat
  import mel_pkg::*;
#(
    parameter bit STRIPS = 1'b0,
    localparam int unsigned DEPTH = STRIPS ? SG_DEPTH : DC_DEPTH,
    localparam int unsigned PAYLOAD_W = STRIPS ? 2 * STRIP_IDX_W + TOT_W : PIX_ADDR_W + TOT_W + FINE_W,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  tsx_t                       now_i,
    input  logic                       wr_valid_i,
    input  logic                       wr_drop_i,
    input  logic [      PAYLOAD_W-1:0] wr_payload_i,
    input  tsx_t                       wr_t_i,
    input  logic                       wr_epoch_i,
    output logic                       wr_stored_o,
    input  logic [ $bits(bcast_t)-1:0] bcast_i,
    input  logic [$bits(horizon_t)-1:0] horizon_i,
    input  logic [$bits(release_t)-1:0] release_i,
    output logic                       ne_o,
    output logic                       credit_o,
    output logic                       cp_valid_o,
    input  logic                       cp_ready_i,
    output logic                       cp_marker_o,
    output logic [         SLOT_W-1:0] cp_slot_o,
    output logic [      PAYLOAD_W-1:0] cp_payload_o,
    output ts_t                        cp_t_o,
    output logic                       cp_epoch_o,
    output logic [     LOSS_CNT_W-1:0] cp_loss_o,
    output logic                       overflow_o,
    output logic                       expired_o,
    output logic                       full_o,
    output logic [        COUNT_W-1:0] used_o
);

  mel_match_buffer #(
      .payload_t(logic [PAYLOAD_W-1:0]),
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
      .wr_stored_o (wr_stored_o),
      .bcast_i     (bcast_t'(bcast_i)),
      .horizon_i   (horizon_t'(horizon_i)),
      .release_i   (release_t'(release_i)),
      .ne_o        (ne_o),
      .credit_o    (credit_o),
      .cp_valid_o  (cp_valid_o),
      .cp_ready_i  (cp_ready_i),
      .cp_marker_o (cp_marker_o),
      .cp_slot_o   (cp_slot_o),
      .cp_payload_o(cp_payload_o),
      .cp_t_o      (cp_t_o),
      .cp_epoch_o  (cp_epoch_o),
      .cp_loss_o   (cp_loss_o),
      .overflow_o  (overflow_o),
      .expired_o   (expired_o),
      .full_o      (full_o),
      .used_o      (used_o)
  );

endmodule
