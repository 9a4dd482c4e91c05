// Formal harness of the epoch handover: timebase, reconfiguration and configuration
module mel_ho_formal
  import mel_pkg::*;
(
    input logic                   clk,
    input cfg_t                   cfg_i,
    input cmd_epoch_t             cmd_epoch_i,
    input reg_req_t               reg_req_i,
    input horizon_t               horizon_i,
    input logic                   locked_i,
    input logic       [CNT_W-1:0] mon_value_i,
    input logic                   rd_ready_i
);

  localparam int unsigned FRAME_CYCLES = 16;

  // The table registers time_info once and the horizon tree and its output
  // add seven more, so horizon validity trails live by eight cycles.
  localparam int unsigned HORIZON_LAG = 8;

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

  mel_reconfig u_reconfig (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg),
      .time_info_i     (time_info),
      .cmd_epoch_i     (cmd_epoch_i),
      .horizon_i       (horizon_i),
      .epoch_ctl_o     (epoch_ctl),
      .refused_switch_o(refused_switch)
  );

  // The configuration unit, or in the core proof a free configuration whose
  // live banks hold still, which the full proof shows the unit guarantees
`ifdef MEL_HO_FREE_CFG
  cfg_t cfg_prev_q;

  always_ff @(posedge clk) begin
    cfg_prev_q <= cfg_i;
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      if (started_q && time_info.live[e] && u_props.live_prev_q[e]) begin
        assume (cfg_i.bank[e] == cfg_prev_q.bank[e]);
      end
    end
  end

  assign cfg           = cfg_i;
  assign mask_req      = '0;
  assign mon_sel       = '0;
  assign rd_word       = '0;
  assign rd_valid      = 1'b0;
  assign refused_write = 1'b0;
  assign tmr_corr      = '0;
`else
  mel_config #(
      .NUM_SRC(2)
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

`endif

  mel_ho_props u_props (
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
      .refused_write_i (refused_write)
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

    // Horizon as the validation table drives it: valid trails live, and
    // the time never runs ahead of now or backwards
    for (int e = 0; e < 2; e++) begin
      assume (horizon_i.valid[e] == live_hist_q[HORIZON_LAG-1][e]);
      if (horizon_i.valid[e]) begin
        assume (!tsx_before(time_info.now - tsx_t'(TIME_LEAD), horizon_i.time_x[e]));
      end
      if (horizon_i.valid[e] && horizon_prev_q.valid[e]) begin
        assume (!tsx_before(horizon_i.time_x[e], horizon_prev_q.time_x[e]));
      end
    end
  end

endmodule
