// Match core of one strip group, laid out as a unit of its own
module mel_sg_match_core
  import mel_pkg::*;
#(
    localparam int unsigned PAYLOAD_W = 2 * STRIP_IDX_W + TOT_W,
    localparam int unsigned CNT_W = $clog2(SG_DEPTH + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      wr_valid_i,
    input  logic                      wr_drop_i,
    input  logic     [ PAYLOAD_W-1:0] wr_payload_i,
    input  tsx_t                      wr_t_i,
    input  logic                      wr_epoch_i,
    input  bcast_t                    bcast_i,
    input  horizon_t                  horizon_i,
    input  release_t                  release_i,
    output logic                      ne_o,
    output logic                      credit_o,
    output logic                      cp_valid_o,
    input  logic                      cp_ready_i,
    output logic                      cp_marker_o,
    output logic     [    SLOT_W-1:0] cp_slot_o,
    output logic     [ PAYLOAD_W-1:0] cp_payload_o,
    output ts_t                       cp_t_o,
    output logic                      cp_epoch_o,
    output logic     [LOSS_CNT_W-1:0] cp_loss_o,
    output logic                      overflow_o,
    output logic                      expired_o,
    output logic                      full_o,
    output logic     [     CNT_W-1:0] used_o
);

  // Same payload width as the strip group's first, last and ToT fields
  mel_match_buffer #(
      .payload_t(logic [PAYLOAD_W-1:0]),
      .DEPTH    (SG_DEPTH)
  ) u_match_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid_i  (wr_valid_i),
      .wr_drop_i   (wr_drop_i),
      .wr_payload_i(wr_payload_i),
      .wr_t_i      (wr_t_i),
      .wr_epoch_i  (wr_epoch_i),
      .bcast_i     (bcast_i),
      .horizon_i   (horizon_i),
      .release_i   (release_i),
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
