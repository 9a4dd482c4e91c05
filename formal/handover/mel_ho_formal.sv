// Formal harness of the epoch handover: timebase, reconfiguration and configuration
module mel_ho_formal
  import mel_pkg::*;
#(
    parameter int unsigned SWITCH_LEAD = MIN_SWITCH_LEAD,
    parameter int unsigned RESET_DFE   = DFE_DEFAULT,
    parameter bit          RESET_FINE  = 1'b0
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

  // Configuration after reset, with a shorter D_fe for the cover run. The
  // cover run also starts with FINE_EN set in bank 0, so that its first
  // release already needs the margin. Register writes reach FINE_EN of
  // either bank in every run.
  function automatic cfg_t reset_cfg();
    cfg_t value;
    value = CFG_DEFAULT;
    value.bank[0].dfe = DFE_W'(RESET_DFE);
    value.bank[1].dfe = DFE_W'(RESET_DFE);
    value.bank[0].fine_en = RESET_FINE;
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
  time_info_t          time_info;
  logic       [TS_W:0] time_bus;
  epoch_ctl_t          epoch_ctl;
  logic                refused_switch;
  logic                refused_write;

  mel_ho_dut #(
      .SWITCH_LEAD    (SWITCH_LEAD),
      .RESET_CFG      (RESET_CFG),
      .HORIZON_AGE_MAX(HORIZON_AGE_MAX)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_epoch_i     (cmd_epoch_i),
      .reg_req_i       (reg_req_i),
      .horizon_i       (horizon_i),
      .locked_i        (locked_i),
      .mon_value_i     (mon_value_i),
      .rd_ready_i      (rd_ready_i),
      .time_info_o     (time_info),
      .time_bus_o      (time_bus),
      .epoch_ctl_o     (epoch_ctl),
      .refused_switch_o(refused_switch),
      .refused_write_o (refused_write)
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
    // limit on every stored time, and so it is never far.
    for (int e = 0; e < 2; e++) begin
      assume (horizon_i.valid[e] == live_hist_q[HORIZON_LAG-1][e]);
      assume (!horizon_i.far_past[e]);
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
