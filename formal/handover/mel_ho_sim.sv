// Random-stimulus simulation of the epoch handover checks under Verilator
module mel_ho_sim
  import mel_pkg::*;
#(
    parameter int unsigned CYCLES = 300000,
    parameter int unsigned SEED   = 1
);

  localparam int unsigned FRAME_CYCLES = 16;
  localparam int unsigned HORIZON_LAG = 8;
  localparam int unsigned RESET_AT = CYCLES / 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Units
  cmd_epoch_t             cmd_epoch;
  reg_req_t               reg_req;
  horizon_t               horizon;
  logic                   locked;
  logic       [CNT_W-1:0] mon_value;
  logic                   rd_ready;
  time_info_t             time_info;
  logic       [   TS_W:0] time_bus;
  epoch_ctl_t             epoch_ctl;
  logic                   refused_switch;
  cfg_t                   cfg;
  mask_req_t              mask_req;
  logic                   refused_write;
  // Outputs toward the sources, monitor and framer
  /* verilator lint_off UNUSEDSIGNAL */
  val_req_t               val_req;
  logic       [SRC_W+2:0] mon_sel;
  word_t                  rd_word;
  logic                   rd_valid;
  logic       [      7:0] tmr_corr;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .cmd_epoch_i     (cmd_epoch),
      .horizon_i       (horizon),
      .epoch_ctl_o     (epoch_ctl),
      .refused_switch_o(refused_switch)
  );

  mel_config #(
      .NUM_SRC(2)
  ) u_config (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_i      (reg_req),
      .epoch_ctl_i    (epoch_ctl),
      .time_info_i    (time_info),
      .locked_i       (locked),
      .cfg_o          (cfg),
      .mask_req_o     (mask_req),
      .mask_rsp_i     ('0),
      .mon_sel_o      (mon_sel),
      .mon_value_i    (mon_value),
      .rd_word_o      (rd_word),
      .rd_valid_o     (rd_valid),
      .rd_ready_i     (rd_ready),
      .refused_write_o(refused_write),
      .tmr_corr_o     (tmr_corr)
  );

  mel_ho_props u_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_bus_i      (time_bus),
      .time_info_i     (time_info),
      .cmd_epoch_i     (cmd_epoch),
      .reg_req_i       (reg_req),
      .horizon_i       (horizon),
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

  // Stimulus state
  int unsigned                        cycle;
  int unsigned                        cmd_gap;
  logic        [HORIZON_LAG-1:0][1:0] live_hist;
  tsx_t                               tick;

  assign tick = time_info.now - tsx_t'(TIME_LEAD);

  initial begin
    rst_n = 1'b0;
    void'($urandom(SEED));
    cmd_epoch        = '0;
    reg_req          = '0;
    horizon          = '0;
    locked           = 1'b0;
    mon_value        = '0;
    rd_ready         = 1'b0;
    cycle            = 0;
    toggles          = 0;
    releases         = 0;
    refused_switches = 0;
    refused_writes   = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  // Reach of the run
  int unsigned toggles;
  int unsigned releases;
  int unsigned refused_switches;
  int unsigned refused_writes;

  always @(posedge clk) begin
    if (rst_n) begin
      toggles          <= toggles + 32'(epoch_ctl.toggle);
      releases         <= releases + 32'(epoch_ctl.release_valid);
      refused_switches <= refused_switches + 32'(refused_switch);
      refused_writes   <= refused_writes + 32'(refused_write);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_AT) begin
      rst_n <= 1'b0;
    end else if (cycle == RESET_AT + 3) begin
      rst_n <= 1'b1;
    end
    if (cycle == CYCLES) begin
      $display(
          "mel_ho_sim: %0d cycles, %0d toggles, %0d releases, %0d refused switches, %0d refused writes",
          CYCLES, toggles, releases, refused_switches, refused_writes);
      $finish;
    end
  end

  // Drive on the falling edge so the units sample settled inputs
  always @(negedge clk) begin
    cmd_epoch <= '0;
    reg_req   <= '0;
    locked    <= 1'($urandom);
    mon_value <= CNT_W'($urandom);
    rd_ready  <= 1'($urandom);

    if (!rst_n) begin
      cmd_gap   <= FRAME_CYCLES;
      live_hist <= '0;
      horizon   <= '0;
    end else begin
      // Horizon trails live, and its time only moves forward up to now
      live_hist <= {live_hist[HORIZON_LAG-2:0], time_info.live};
      for (int e = 0; e < 2; e++) begin
        tsx_t target;
        target = tick - tsx_t'($urandom_range(0, 600));
        horizon.valid[e] <= live_hist[HORIZON_LAG-2][e];
        if (!horizon.valid[e]) begin
          horizon.time_x[e] <= tick - tsx_t'(1000);
        end else if (tsx_before(horizon.time_x[e], target) && $urandom_range(0, 3) == 0) begin
          horizon.time_x[e] <= target;
        end
      end

      // One command per frame
      cmd_gap <= (cmd_gap < FRAME_CYCLES) ? cmd_gap + 1 : cmd_gap;
      if (cmd_gap >= FRAME_CYCLES && $urandom_range(0, 9) == 0) begin
        cmd_gap <= 1;
        case ($urandom_range(
            0, 5
        ))
          0: begin
            cmd_epoch.ts_reset <= 1'b1;
          end
          1, 2: begin
            cmd_epoch.switch_valid <= 1'b1;
            cmd_epoch.switch_at <= time_bus[TS_W-1:0] + (($urandom_range(
                0, 7
            ) == 0) ? ts_t'($urandom) : ts_t'($urandom_range(
                60, 400
            )));
          end
          default: begin
            reg_req.valid <= 1'b1;
            reg_req.write <= ($urandom_range(0, 3) != 0);
            reg_req.addr <= ($urandom_range(
                0, 3
            ) == 0) ? 8'h09 : 8'h10 + REG_ADDR_W'($urandom_range(
                0, 15
            ));
            reg_req.data <= ($urandom_range(
                0, 1
            ) == 0) ? REG_DATA_W'($urandom_range(
                0, 120
            )) : REG_DATA_W'($urandom);
          end
        endcase
      end
    end
  end

endmodule
