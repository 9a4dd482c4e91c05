// Formal harness of the epoch handover: timebase, reconfiguration and configuration
module mel_ho_formal
  import mel_pkg::*;
#(
    parameter int unsigned SWITCH_LEAD = MIN_SWITCH_LEAD,
    parameter int unsigned RESET_DFE   = DFE_DEFAULT
) (
    input logic                   clk,
    input cmd_epoch_t             cmd_epoch_i,
    input reg_req_t               reg_req_i,
    input horizon_t               horizon_i,
    input logic                   locked_i,
    input logic       [CNT_W-1:0] mon_value_i,
    input logic                   rd_ready_i
);

  localparam int unsigned FRAME_CYCLES = 16;

  // Configuration after reset, with a shorter D_fe for the cover run
  function automatic cfg_t reset_cfg();
    cfg_t value;
    value = CFG_DEFAULT;
    value.bank[0].dfe = DFE_W'(RESET_DFE);
    value.bank[1].dfe = DFE_W'(RESET_DFE);
    return value;
  endfunction

  localparam cfg_t RESET_CFG = reset_cfg();

  // The table registers time_info once and the horizon tree and its output
  // add seven more, so horizon validity trails live by eight cycles.
  localparam int unsigned HORIZON_LAG = 8;
  localparam int unsigned HORIZON_AGE_MAX = 2 ** 15;

  // Reset in the first cycle only
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Units under test
  time_info_t             time_info;
  val_req_t               val_req;
  logic       [   TS_W:0] time_bus;
  epoch_ctl_t             epoch_ctl;
  logic                   refused_switch;
  cfg_t                   cfg;
  mask_req_t              mask_req;
  logic       [SRC_W+2:0] mon_sel;
  word_t                  rd_word;
  logic                   rd_valid;
  logic                   refused_write;
  logic       [      7:0] tmr_corr;

  mel_timebase u_timebase (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (cfg),
      .epoch_ctl_i(epoch_ctl),
      .cmd_val_i  ('0),
      .time_bus_o (time_bus),
      .time_info_o(time_info),
      .val_req_o  (val_req)
  );

  mel_reconfig #(
      .SWITCH_LEAD(SWITCH_LEAD)
  ) u_reconfig (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg),
      .time_info_i     (time_info),
      .cmd_epoch_i     (cmd_epoch_i),
      .horizon_i       (horizon_i),
      .epoch_ctl_o     (epoch_ctl),
      .refused_switch_o(refused_switch)
  );

  mel_config #(
      .NUM_SRC  (2),
      .RESET_CFG(RESET_CFG)
  ) u_config (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_i      (reg_req_i),
      .epoch_ctl_i    (epoch_ctl),
      .time_info_i    (time_info),
      .locked_i       (locked_i),
      .cfg_o          (cfg),
      .mask_req_o     (mask_req),
      .mask_rsp_i     ('0),
      .mon_sel_o      (mon_sel),
      .mon_value_i    (mon_value_i),
      .rd_word_o      (rd_word),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready_i),
      .refused_write_o(refused_write),
      .tmr_corr_o     (tmr_corr)
  );

  mel_ho_props #(
      .HORIZON_AGE_MAX(HORIZON_AGE_MAX),
      .SWITCH_LEAD    (SWITCH_LEAD)
  ) u_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_bus_i      (time_bus),
      .time_info_i     (time_info),
      .cmd_epoch_i     (cmd_epoch_i),
      .reg_req_i       (reg_req_i),
      .horizon_i       (horizon_i),
      .epoch_ctl_i     (epoch_ctl),
      .refused_switch_i(refused_switch),
      .cfg_i           (cfg),
      .mask_req_i      (mask_req),
      .refused_write_i (refused_write),
      .reconfig_state_i(u_reconfig.state_q),
      .toggle_at_i     (u_reconfig.toggle_at_q),
      .last_old_i      (u_reconfig.last_old_q),
      .fe_span_i       (u_reconfig.fe_span_q),
      .fe_due_i        (u_reconfig.fe_due_q),
      .fe_done_i       (u_reconfig.fe_done_q),
      .release_due_i   (u_reconfig.release_due_q),
      .release_tick_i  (u_reconfig.release_tick_q)
  );

  // Command spacing and horizon history
  logic     [            4:0]      cmd_gap_q;
  logic     [HORIZON_LAG-1:0][1:0] live_hist_q;
  horizon_t                        horizon_prev_q;
  logic                            command;

  assign command = cmd_epoch_i.switch_valid || cmd_epoch_i.ts_reset || reg_req_i.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_gap_q      <= 5'(FRAME_CYCLES);
      live_hist_q    <= '0;
      horizon_prev_q <= '0;
    end else begin
      if (command) begin
        cmd_gap_q <= 5'd1;
      end else if (cmd_gap_q != 5'(FRAME_CYCLES)) begin
        cmd_gap_q <= cmd_gap_q + 1'b1;
      end
      live_hist_q    <= {live_hist_q[HORIZON_LAG-2:0], time_info.live};
      horizon_prev_q <= horizon_i;
    end
  end

  // Legal inputs
  always_comb begin
    if (!rst_n) begin
      assume (!command);
    end

    // One decoded command per frame
    if (command) begin
      assume (cmd_gap_q == 5'(FRAME_CYCLES));
      assume (32'(cmd_epoch_i.switch_valid) + 32'(cmd_epoch_i.ts_reset) +
              32'(reg_req_i.valid) == 1);
    end

    // Horizon as the validation table drives it. Valid trails live, and the
    // time never runs ahead of the current tick or backwards. It also stays
    // within HORIZON_AGE_MAX ticks of the current tick, which is the age
    // limit on every stored time.
    for (int e = 0; e < 2; e++) begin
      assume (horizon_i.valid[e] == live_hist_q[HORIZON_LAG-1][e]);
      if (horizon_i.valid[e]) begin
        assume (tsx_t'(time_info.now - tsx_t'(TIME_LEAD) - horizon_i.time_x[e]) <=
                tsx_t'(HORIZON_AGE_MAX));
      end
      if (horizon_i.valid[e] && horizon_prev_q.valid[e]) begin
        assume (!tsx_before(horizon_i.time_x[e], horizon_prev_q.time_x[e]));
      end
    end
  end

endmodule
