// Event builder and output framer wired as in mel_top, for prove.sh
//
// Signal names follow mel_top. The reset synchronizer is left out, so rst_n
// stands for rst_sync_n there and may fall or rise in any cycle.
module mel_build_frame
  import mel_pkg::*;
#(
    parameter  int unsigned NUM_DC  = NUM_DC_MAX,
    parameter  int unsigned NUM_SG  = NUM_SG_MAX,
    localparam int unsigned NUM_SRC = NUM_DC + NUM_SG
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  cfg_t                                    cfg,
    input  slot_info_t                              slot_info,
    input  logic                                    slot_ready,
    output logic                                    slot_start,
    output logic                                    slot_done,
    input  rq_word_t   [  NUM_SRC-1:0]              rq_word,
    input  logic       [  NUM_SRC-1:0]              rq_valid,
    output logic       [  NUM_SRC-1:0]              rq_pop,
    output trunc_evt_t                              trunc_evt,
    input  svc_word_t                               svc_word,
    input  logic                                    svc_valid,
    output logic                                    svc_ready,
    input  word_t                                   rd_word,
    input  logic                                    rd_valid,
    output logic                                    rd_ready,
    input  logic       [NUM_LANES-1:0]              lane_strobe,
    output logic       [NUM_LANES-1:0][BLOCK_W-1:0] lane_block
);

  // Event builder
  evt_word_t evt_word;
  logic      evt_valid;
  logic      evt_ready;

  mel_event_builder #(
      .NUM_SRC(NUM_SRC),
      .NUM_DC (NUM_DC),
      .slot_t (slot_info_t),
      .rq_t   (rq_word_t),
      .out_t  (evt_word_t)
  ) u_event_builder (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_i      (slot_info),
      .slot_start_o(slot_start),
      .slot_done_o (slot_done),
      .rq_word_i   (rq_word),
      .rq_valid_i  (rq_valid),
      .rq_pop_o    (rq_pop),
      .evt_o       (evt_word),
      .evt_valid_o (evt_valid),
      .evt_ready_i (evt_ready),
      .trunc_o     (trunc_evt)
  );

  // Output framer
  mel_output_framer #(
      .evt_t(evt_word_t),
      .svc_t(svc_word_t)
  ) u_output_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_i        (cfg),
      .evt_i        (evt_word),
      .evt_valid_i  (evt_valid),
      .evt_ready_o  (evt_ready),
      .slot_ready_i (slot_ready),
      .svc_i        (svc_word),
      .svc_valid_i  (svc_valid),
      .svc_ready_o  (svc_ready),
      .rd_i         (rd_word),
      .rd_valid_i   (rd_valid),
      .rd_ready_o   (rd_ready),
      .lane_strobe_i(lane_strobe),
      .lane_block_o (lane_block)
  );

endmodule
