// Melodica-ROC digital periphery, top level
//
// Hits wait in 64 double-column buffers and 8 strip groups until the
// validation table broadcasts a validation that claims them. The event
// builder collects the copies in validation order and the framer sends them
// as scrambled 64b/66b blocks on one to four lanes. Configuration sits in two
// triplicated banks, one per live epoch, and every hit carries its epoch.
module mel_top
  import mel_pkg::*;
#(
  parameter int unsigned NUM_DC = NUM_DC_MAX,
  parameter int unsigned NUM_SG = NUM_SG_MAX
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  cmd_serial,
  output logic [TS_W:0]                         time_bus,
  input  logic [NUM_DC-1:0]                     col_valid,
  output logic [NUM_DC-1:0]                     col_ready,
  input  col_hit_t [NUM_DC-1:0]                 col_hit,
  input  logic [NUM_SG-1:0]                     strip_valid,
  output logic [NUM_SG-1:0]                     strip_ready,
  input  strip_hit_t [NUM_SG-1:0]               strip_hit,
  input  logic [NUM_SG-1:0][STRIPS_PER_SG-1:0]  strip_prompt,
  input  logic [NUM_LANES-1:0]                  lane_strobe,
  output logic [NUM_LANES-1:0][BLOCK_W-1:0]     lane_block
);

  localparam int unsigned NUM_SRC = NUM_DC + NUM_SG;

  // Reset
  logic rst_sync_n;

  mel_reset_sync u_reset_sync (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_sync_n (rst_sync_n)
  );

  // Command path
  cmd_val_t   cmd_val;
  cmd_epoch_t cmd_epoch;
  reg_req_t   reg_req;
  cmd_rej_t   cmd_rej;
  cmd_err_t   cmd_err;
  logic       cmd_locked;
  time_info_t time_info;
  val_req_t   val_req;
  epoch_ctl_t epoch_ctl;
  cfg_t       cfg;
  horizon_t   horizon;
  logic       refused_switch;
  logic       refused_write;
  logic [7:0] tmr_corrections;

  mel_cmd_decoder u_cmd_decoder (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .cmd_serial  (cmd_serial),
    .time_info_i (time_info),
    .val_o       (cmd_val),
    .epoch_o     (cmd_epoch),
    .reg_o       (reg_req),
    .rej_o       (cmd_rej),
    .err_o       (cmd_err),
    .locked_o    (cmd_locked)
  );

  mel_timebase u_timebase (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .cfg_i       (cfg),
    .epoch_ctl_i (epoch_ctl),
    .cmd_val_i   (cmd_val),
    .time_bus_o  (time_bus),
    .time_info_o (time_info),
    .val_req_o   (val_req)
  );

  mel_reconfig u_reconfig (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .cfg_i            (cfg),
    .cmd_epoch_i      (cmd_epoch),
    .time_info_i      (time_info),
    .horizon_i        (horizon),
    .epoch_ctl_o      (epoch_ctl),
    .refused_switch_o (refused_switch)
  );

  // Configuration and mask bus
  mask_req_t                  mask_req;
  mask_rsp_t [NUM_SRC-1:0]    mask_rsp;
  mask_rsp_t                  mask_rsp_any;
  logic [SRC_W+2:0]           mon_sel;
  logic [CNT_W-1:0]           mon_value;
  word_t                      rd_word;
  logic                       rd_valid;
  logic                       rd_ready;
  hot_tick_t                  hot_tick;

  mel_config #(
    .req_t   (reg_req_t),
    .NUM_SRC (NUM_SRC),
    .NUM_DC  (NUM_DC),
    .NUM_SG  (NUM_SG)
  ) u_config (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .reg_req_i       (reg_req),
    .epoch_ctl_i     (epoch_ctl),
    .time_info_i     (time_info),
    .locked_i        (cmd_locked),
    .cfg_o           (cfg),
    .mask_req_o      (mask_req),
    .mask_rsp_i      (mask_rsp_any),
    .mon_sel_o       (mon_sel),
    .mon_value_i     (mon_value),
    .rd_word_o       (rd_word),
    .rd_valid_o      (rd_valid),
    .rd_ready_i      (rd_ready),
    .refused_write_o (refused_write),
    .tmr_corr_o      (tmr_corrections),
    .hot_tick_o      (hot_tick)
  );

  // Mask readback: only the addressed source answers
  always_comb begin
    mask_rsp_any = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      mask_rsp_any.valid = mask_rsp_any.valid | mask_rsp[s].valid;
      mask_rsp_any.data  = mask_rsp_any.data | mask_rsp[s].data;
    end
  end

  // Per-source configuration and epoch release
  src_cfg_t src_cfg;
  release_t release_cmd;

  assign src_cfg.live    = time_info.live;
  assign src_cfg.dfe[0]  = cfg.bank[0].dfe;
  assign src_cfg.dfe[1]  = cfg.bank[1].dfe;
  assign src_cfg.fine_en = {cfg.bank[1].fine_en, cfg.bank[0].fine_en};
  assign release_cmd.valid = epoch_ctl.release_valid;
  assign release_cmd.idx   = epoch_ctl.release_idx;

  // Validation table
  bcast_t                 bcast;
  logic [NUM_SRC-1:0]     src_ne;
  logic [NUM_SRC-1:0]     src_credit;
  logic [NUM_SG-1:0]      sg_prompt;
  slot_info_t             slot_info;
  logic                   slot_ready;
  logic                   slot_start;
  logic                   slot_done;
  glb_evt_t               glb_evt;

  mel_validation_table #(
    .NUM_SRC (NUM_SRC),
    .NUM_SG  (NUM_SG),
    .slot_t  (slot_info_t),
    .bcast_t (bcast_t)
  ) u_validation_table (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .cfg_i            (cfg),
    .time_info_i      (time_info),
    .val_req_i        (val_req),
    .rej_i            (cmd_rej),
    .prompt_i         (sg_prompt),
    .bcast_o          (bcast),
    .credit_i         (src_credit),
    .ne_i             (src_ne),
    .horizon_o        (horizon),
    .slot_o           (slot_info),
    .slot_ready_o     (slot_ready),
    .slot_start_i     (slot_start),
    .slot_done_i      (slot_done),
    .glb_evt_o        (glb_evt)
  );

  // Sources
  rq_word_t [NUM_SRC-1:0]   rq_word;
  logic [NUM_SRC-1:0]       rq_valid;
  logic [NUM_SRC-1:0]       rq_pop;
  src_evt_t [NUM_SRC-1:0]   src_evt;

  for (genvar d = 0; d < NUM_DC; d++) begin : g_dc
    mel_dc_buffer #(
      .SRC_ID (d),
      .hit_t  (col_hit_t),
      .rq_t   (rq_word_t)
    ) u_dc_buffer (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .col_valid_i (col_valid[d]),
      .col_ready_o (col_ready[d]),
      .col_hit_i   (col_hit[d]),
      .time_info_i (time_info),
      .src_cfg_i   (src_cfg),
      .bcast_i     (bcast),
      .horizon_i   (horizon),
      .release_i   (release_cmd),
      .hot_tick_i  (hot_tick),
      .ne_o        (src_ne[d]),
      .credit_o    (src_credit[d]),
      .rq_word_o   (rq_word[d]),
      .rq_valid_o  (rq_valid[d]),
      .rq_pop_i    (rq_pop[d]),
      .mask_req_i  (mask_req),
      .mask_rsp_o  (mask_rsp[d]),
      .evt_o       (src_evt[d])
    );
  end

  for (genvar g = 0; g < NUM_SG; g++) begin : g_sg
    mel_strip_group #(
      .SRC_ID (NUM_DC_MAX + g),
      .hit_t  (strip_hit_t),
      .rq_t   (rq_word_t)
    ) u_strip_group (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .strip_valid_i  (strip_valid[g]),
      .strip_ready_o  (strip_ready[g]),
      .strip_hit_i    (strip_hit[g]),
      .strip_prompt_i (strip_prompt[g]),
      .prompt_o       (sg_prompt[g]),
      .time_info_i    (time_info),
      .src_cfg_i      (src_cfg),
      .bcast_i        (bcast),
      .horizon_i      (horizon),
      .release_i      (release_cmd),
      .ne_o           (src_ne[NUM_DC+g]),
      .credit_o       (src_credit[NUM_DC+g]),
      .rq_word_o      (rq_word[NUM_DC+g]),
      .rq_valid_o     (rq_valid[NUM_DC+g]),
      .rq_pop_i       (rq_pop[NUM_DC+g]),
      .mask_req_i     (mask_req),
      .mask_rsp_o     (mask_rsp[NUM_DC+g]),
      .evt_o          (src_evt[NUM_DC+g])
    );
  end

  // Event builder
  evt_word_t  evt_word;
  logic       evt_valid;
  logic       evt_ready;
  trunc_evt_t trunc_evt;

  mel_event_builder #(
    .NUM_SRC (NUM_SRC),
    .NUM_DC  (NUM_DC),
    .slot_t  (slot_info_t),
    .rq_t    (rq_word_t),
    .out_t   (evt_word_t)
  ) u_event_builder (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .slot_i       (slot_info),
    .slot_start_o (slot_start),
    .slot_done_o  (slot_done),
    .rq_word_i    (rq_word),
    .rq_valid_i   (rq_valid),
    .rq_pop_o     (rq_pop),
    .evt_o        (evt_word),
    .evt_valid_o  (evt_valid),
    .evt_ready_i  (evt_ready),
    .trunc_o      (trunc_evt)
  );

  // Monitor
  svc_word_t svc_word;
  logic      svc_valid;
  logic      svc_ready;

  mel_monitor #(
    .NUM_SRC (NUM_SRC),
    .NUM_DC  (NUM_DC)
  ) u_monitor (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .cfg_i       (cfg),
    .src_evt_i   (src_evt),
    .trunc_i     (trunc_evt),
    .glb_evt_i   (glb_evt),
    .refused_switch_i (refused_switch),
    .refused_write_i  (refused_write),
    .cmd_err_i   (cmd_err),
    .tmr_corr_i  (tmr_corrections),
    .mon_sel_i   (mon_sel),
    .mon_value_o (mon_value),
    .svc_o       (svc_word),
    .svc_valid_o (svc_valid),
    .svc_ready_i (svc_ready)
  );

  // Output framer
  mel_output_framer #(
    .evt_t (evt_word_t),
    .svc_t (svc_word_t)
  ) u_output_framer (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .cfg_i         (cfg),
    .evt_i         (evt_word),
    .evt_valid_i   (evt_valid),
    .evt_ready_o   (evt_ready),
    .slot_ready_i  (slot_ready),
    .svc_i         (svc_word),
    .svc_valid_i   (svc_valid),
    .svc_ready_o   (svc_ready),
    .rd_i          (rd_word),
    .rd_valid_i    (rd_valid),
    .rd_ready_o    (rd_ready),
    .lane_strobe_i (lane_strobe),
    .lane_block_o  (lane_block)
  );

`ifndef SYNTHESIS
  // Reset state at the ports
  // We count edges since rst_n rose, straight from the port, so a wrong
  // synchronizer shows up as ports leaving reset a cycle early or late. The
  // ports leave reset at the third edge, two for the synchronizer and one for
  // the output registers. The checks sample on the falling edge, because in
  // simulation a power-up reset only reaches the flops at the first rising edge.
  localparam int unsigned RESET_PORT_EDGES = 3;

  logic [1:0] edges_since_reset;
  logic       ports_in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset <= '0;
    end else if (edges_since_reset != 2'(RESET_PORT_EDGES)) begin
      edges_since_reset <= edges_since_reset + 2'd1;
    end
  end

  assign ports_in_reset = edges_since_reset != 2'(RESET_PORT_EDGES);

  a_no_col_ready_in_reset :
  assert property (@(negedge clk) ports_in_reset |-> col_ready == '0)
  else $error("col_ready asserted in reset or in the cycle after release");

  a_no_strip_ready_in_reset :
  assert property (@(negedge clk) ports_in_reset |-> strip_ready == '0)
  else $error("strip_ready asserted in reset or in the cycle after release");

  a_time_bus_zero_in_reset :
  assert property (@(negedge clk) ports_in_reset |-> time_bus == '0)
  else $error("time_bus not zero in reset or in the cycle after release");

  a_lanes_idle_in_reset :
  assert property (@(negedge clk) ports_in_reset |-> lane_block == {NUM_LANES{IDLE_BLOCK}})
  else $error("a lane does not carry the idle block in reset");

  // Column rate
  logic [NUM_DC-1:0] col_accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_accepted_q <= '0;
    end else begin
      col_accepted_q <= col_valid & col_ready;
    end
  end

  a_col_ready_otherwise_high :
  assert property (@(negedge clk) !ports_in_reset |-> (col_ready | col_accepted_q) == '1)
  else $error("col_ready low without an accepted hit in the cycle before");

  // Interval boundary in every column
  // Each column registers the shared tick once on entry, so every copy must
  // equal the timer output of the cycle before.
  for (genvar d = 0; d < NUM_DC; d++) begin : g_hot_tick_check
    a_hot_tick_same_cycle :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
      g_dc[d].u_dc_buffer.u_hot.hot_tick_q == $past(hot_tick))
    else $error("double column %0d sees the hot interval tick in another cycle", d);
  end
`endif

endmodule
