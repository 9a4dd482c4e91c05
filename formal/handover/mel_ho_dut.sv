// Timebase, reconfiguration and configuration units with the handover checks
module mel_ho_dut
  import mel_pkg::*;
#(
    parameter int unsigned SWITCH_LEAD      = MIN_SWITCH_LEAD,
    parameter cfg_t        RESET_CFG        = CFG_DEFAULT,
    parameter int unsigned HORIZON_AGE_MAX  = 2 ** 15,
    parameter bit          HORIZON_AGE_KEPT = 1'b1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  cmd_epoch_t             cmd_epoch_i,
    input  reg_req_t               reg_req_i,
    input  horizon_t               horizon_i,
    input  logic                   locked_i,
    input  logic       [CNT_W-1:0] mon_value_i,
    input  logic                   rd_ready_i,
    output time_info_t             time_info_o,
    output logic       [   TS_W:0] time_bus_o,
    output epoch_ctl_t             epoch_ctl_o,
    output logic                   refused_switch_o,
    output logic                   refused_write_o
);

  cfg_t                  cfg;
  mask_req_t             mask_req;
  // Outputs toward the sources, monitor and framer
  /* verilator lint_off UNUSEDSIGNAL */
  val_req_t              val_req;
  logic      [SRC_W+2:0] mon_sel;
  word_t                 rd_word;
  logic                  rd_valid;
  logic      [      7:0] tmr_corr;
  hot_tick_t             hot_tick;
  /* verilator lint_on UNUSEDSIGNAL */

  mel_timebase u_timebase (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (cfg),
      .epoch_ctl_i(epoch_ctl_o),
      .cmd_val_i  ('0),
      .time_bus_o (time_bus_o),
      .time_info_o(time_info_o),
      .val_req_o  (val_req)
  );

  mel_reconfig #(
      .SWITCH_LEAD(SWITCH_LEAD)
  ) u_reconfig (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg),
      .time_info_i     (time_info_o),
      .cmd_epoch_i     (cmd_epoch_i),
      .horizon_i       (horizon_i),
      .epoch_ctl_o     (epoch_ctl_o),
      .refused_switch_o(refused_switch_o)
  );

  mel_config #(
      .NUM_SRC  (2),
      .RESET_CFG(RESET_CFG)
  ) u_config (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_i      (reg_req_i),
      .epoch_ctl_i    (epoch_ctl_o),
      .time_info_i    (time_info_o),
      .locked_i       (locked_i),
      .cfg_o          (cfg),
      .mask_req_o     (mask_req),
      .mask_rsp_i     ('0),
      .mon_sel_o      (mon_sel),
      .mon_value_i    (mon_value_i),
      .rd_word_o      (rd_word),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready_i),
      .refused_write_o(refused_write_o),
      .tmr_corr_o     (tmr_corr),
      .hot_tick_o     (hot_tick)
  );

  mel_ho_props #(
      .HORIZON_AGE_MAX (HORIZON_AGE_MAX),
      .HORIZON_AGE_KEPT(HORIZON_AGE_KEPT),
      .SWITCH_LEAD     (SWITCH_LEAD)
  ) u_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_bus_i      (time_bus_o),
      .time_info_i     (time_info_o),
      .cmd_epoch_i     (cmd_epoch_i),
      .reg_req_i       (reg_req_i),
      .horizon_i       (horizon_i),
      .epoch_ctl_i     (epoch_ctl_o),
      .refused_switch_i(refused_switch_o),
      .cfg_i           (cfg),
      .mask_req_i      (mask_req),
      .refused_write_i (refused_write_o),
      .reconfig_state_i(u_reconfig.state_q),
      .toggle_at_i     (u_reconfig.toggle_at_q),
      .last_old_i      (u_reconfig.last_old_q),
      .last_corrected_i(u_reconfig.last_corrected),
      .last_far_i      (u_reconfig.last_far_q),
      .fe_span_i       (u_reconfig.fe_span_q),
      .fe_due_i        (u_reconfig.fe_due_q),
      .fe_done_i       (u_reconfig.fe_done_q),
      .release_due_i   (u_reconfig.release_due_q),
      .release_tick_i  (u_reconfig.release_tick_q),
      .mask_hot_i      (u_config.mask_hot_q),
      .mask_offset_i   (u_config.mask_offset_q)
  );

endmodule
