// Random-stimulus simulation of the epoch handover checks under Verilator
module mel_ho_sim
  import mel_pkg::*;
#(
    parameter int unsigned CYCLES = 300000,
    parameter int unsigned SEED   = 1
);

  localparam int unsigned FRAME_CYCLES = 16;
  localparam int unsigned HORIZON_LAG = 8;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  mel_sim_clock #(
      .CYCLES(CYCLES)
  ) u_clock (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // Units
  cmd_epoch_t             cmd_epoch;
  reg_req_t               reg_req;
  horizon_t               horizon;
  int unsigned            far_left  [2];
  logic                   locked;
  logic       [CNT_W-1:0] mon_value;
  logic                   rd_ready;
  // The stimulus reads a few fields of these
  /* verilator lint_off UNUSEDSIGNAL */
  time_info_t             time_info;
  logic       [   TS_W:0] time_bus;
  epoch_ctl_t             epoch_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   refused_switch;
  logic                   refused_write;

  // The far spells below break the age rule that the formal harness assumes
  mel_ho_dut #(
      .HORIZON_AGE_KEPT(1'b0)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_epoch_i     (cmd_epoch),
      .reg_req_i       (reg_req),
      .horizon_i       (horizon),
      .locked_i        (locked),
      .mon_value_i     (mon_value),
      .rd_ready_i      (rd_ready),
      .time_info_o     (time_info),
      .time_bus_o      (time_bus),
      .epoch_ctl_o     (epoch_ctl),
      .refused_switch_o(refused_switch),
      .refused_write_o (refused_write)
  );

  // Stimulus state
  int unsigned                        cmd_gap;
  logic        [HORIZON_LAG-1:0][1:0] live_hist;
  tsx_t                               tick;

  assign tick = time_info.now - tsx_t'(TIME_LEAD);

  initial begin
    void'($urandom(SEED));
    cmd_epoch        = '0;
    reg_req          = '0;
    horizon          = '0;
    locked           = 1'b0;
    mon_value        = '0;
    rd_ready         = 1'b0;
    toggles          = 0;
    releases         = 0;
    refused_switches = 0;
    refused_writes   = 0;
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
      far_left  <= '{default: 0};
    end else begin
      // Horizon trails live, and its time only moves forward up to now
      live_hist <= {live_hist[HORIZON_LAG-2:0], time_info.live};
      for (int e = 0; e < 2; e++) begin
        tsx_t target;
        target = tick - tsx_t'($urandom_range(0, 600));
        horizon.valid[e] <= live_hist[HORIZON_LAG-2][e];
        // Short far spells, which must hold back any release
        if (far_left[e] != 0) begin
          far_left[e] <= far_left[e] - 1;
        end else if ($urandom_range(0, 999) == 0) begin
          far_left[e] <= $urandom_range(1, 40);
        end
        horizon.far_past[e] <= live_hist[HORIZON_LAG-2][e] && (far_left[e] != 0);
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
            case ($urandom_range(
                0, 7
            ))
              0: reg_req.addr <= 8'h08;
              1, 2: reg_req.addr <= 8'h09;
              3: reg_req.addr <= ($urandom_range(0, 1) == 0) ? 8'h20 : 8'h28;
              default: reg_req.addr <= 8'h10 + REG_ADDR_W'($urandom_range(0, 15));
            endcase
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
