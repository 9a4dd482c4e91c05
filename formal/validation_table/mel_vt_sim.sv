// Random-stimulus simulation of the validation table checks under Verilator
module mel_vt_sim
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC = 4,
    parameter int unsigned NUM_SG  = 2,
    parameter int unsigned CYCLES  = 200000,
    parameter int unsigned SEED    = 1
);

  localparam int unsigned STAMP_AGE = 21;
  localparam int unsigned FRAME_CYCLES = 16;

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
  // Outputs that only other units or the monitor read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     refused_switch;
  logic       [     TS_W:0] time_bus;
  glb_evt_t                 glb_evt;
  logic                     slot_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  cfg_t                     cfg;
  epoch_ctl_t               epoch_ctl;
  cmd_epoch_t               cmd_epoch;
  cmd_val_t                 cmd_val;
  cmd_rej_t                 rej;
  time_info_t               time_info;
  val_req_t                 val_req;
  horizon_t                 horizon;
  // Read by the bound checks only
  /* verilator lint_off UNUSEDSIGNAL */
  bcast_t                   bcast;
  slot_info_t               slot_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ NUM_SG-1:0] prompt;
  logic       [NUM_SRC-1:0] credit;
  logic       [NUM_SRC-1:0] ne;
  logic                     slot_start;
  logic                     slot_done;

  mel_timebase u_timebase (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (cfg),
      .epoch_ctl_i(epoch_ctl),
      .cmd_val_i  (cmd_val),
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

  mel_validation_table #(
      .NUM_SRC(NUM_SRC),
      .NUM_SG (NUM_SG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_i       (cfg),
      .time_info_i (time_info),
      .val_req_i   (val_req),
      .rej_i       (rej),
      .prompt_i    (prompt),
      .bcast_o     (bcast),
      .credit_i    (credit),
      .ne_i        (ne),
      .horizon_o   (horizon),
      .slot_o      (slot_info),
      .slot_ready_o(slot_ready),
      .slot_start_i(slot_start),
      .slot_done_i (slot_done),
      .glb_evt_o   (glb_evt)
  );

  // Random legal bank
  function automatic epoch_cfg_t random_bank();
    epoch_cfg_t bank;
    bank.latency      = LAT_W'($urandom_range(0, 4095));
    bank.window       = WIN_W'($urandom_range(0, 1023));
    bank.mode         = mode_e'($urandom_range(0, 3));
    bank.lanes_m1     = 2'($urandom_range(0, 3));
    bank.dfe          = DFE_W'($urandom_range(0, 400));
    bank.slice_len    = SLICE_W'($urandom_range(256, 1024));
    bank.self_delay   = SELF_DELAY_W'($urandom_range(0, 8191));
    bank.self_holdoff = HOLDOFF_W'($urandom_range(0, 40));
    bank.fine_en      = 1'($urandom_range(0, 1));
    return bank;
  endfunction

  // Stimulus state
  int unsigned               cmd_gap;
  int unsigned               val_gap;
  logic        [  TAG_W-1:0] tag_expected;
  int unsigned               outstanding      [NUM_SRC];
  logic                      building;
  logic                      release_prev;
  logic                      release_idx_prev;
  logic        [NUM_SRC-1:0] credit_roll;
  logic                      start_roll;
  logic                      done_roll;

  assign slot_start = rst_n && slot_info.valid && !building && start_roll;
  assign slot_done  = rst_n && building && done_roll;

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_credit
    assign credit[s] = rst_n && (outstanding[s] != 0) && credit_roll[s];
  end

  initial begin
    void'($urandom(SEED));
    cfg = CFG_DEFAULT;
    cfg.bank[0] = random_bank();
    cfg.bank[1] = random_bank();
    cfg.glb.comp_gamma = COMP_W'($urandom_range(0, 200));
    cfg.glb.comp_focal = COMP_W'($urandom_range(0, 200));
    cfg.glb.l2_hold = L2_HOLD_W'($urandom_range(0, 300));
    cmd_epoch = '0;
    cmd_val = '0;
    rej = '0;
    prompt = '0;
    ne = '0;
    credit_roll = '0;
    start_roll = 1'b0;
    done_roll = 1'b0;
    broadcasts = 0;
    slots_built = 0;
    busy_refusals = 0;
    releases = 0;
    taken = 0;
    late = 0;
    unmatched = 0;
    skips = 0;
  end

  // Reach of the run
  int unsigned broadcasts;
  int unsigned slots_built;
  int unsigned busy_refusals;
  int unsigned releases;
  int unsigned taken;
  int unsigned late;
  int unsigned unmatched;
  int unsigned skips;

  always @(posedge clk) begin
    if (rst_n) begin
      broadcasts    <= broadcasts + 32'(bcast.valid);
      slots_built   <= slots_built + 32'(slot_done);
      busy_refusals <= busy_refusals + 32'(glb_evt.busy);
      releases      <= releases + 32'(epoch_ctl.release_valid);
      taken         <= taken + 32'(glb_evt.reject_taken);
      late          <= late + 32'(glb_evt.reject_late);
      unmatched     <= unmatched + 32'(glb_evt.reject_unmatched);
      skips         <= skips + 32'(dut.skip_valid);
    end
  end

  always @(posedge clk) begin
    if (cycle == CYCLES) begin
      $display(
          "mel_vt_sim: %0d cycles, %0d broadcasts, %0d slots built, %0d busy refusals, %0d releases",
          CYCLES, broadcasts, slots_built, busy_refusals, releases);
      $display("mel_vt_sim: REJECTs %0d taken, %0d late, %0d unmatched, %0d slots skipped", taken,
               late, unmatched, skips);
      $finish;
    end
  end

  // Credits and builder, counted at the edge that samples them
  always @(posedge clk) begin
    if (!rst_n) begin
      building <= 1'b0;
      for (int s = 0; s < NUM_SRC; s++) begin
        outstanding[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        outstanding[s] <= outstanding[s] + 32'(bcast.valid) - 32'(credit[s]);
      end
      if (slot_start) begin
        building <= 1'b1;
      end else if (slot_done) begin
        building <= 1'b0;
      end
    end
  end

  // Drive on the falling edge so the units sample settled inputs
  always @(negedge clk) begin
    cmd_epoch   <= '0;
    cmd_val     <= '0;
    rej         <= '0;
    prompt      <= '0;
    ne          <= NUM_SRC'($urandom);
    credit_roll <= NUM_SRC'($urandom);
    start_roll  <= ($urandom_range(0, 3) == 0);
    done_roll   <= ($urandom_range(0, 7) == 0);

    if (!rst_n) begin
      cmd_gap      <= FRAME_CYCLES;
      val_gap      <= FRAME_CYCLES;
      tag_expected <= '0;
      release_prev <= 1'b0;
    end else begin
      // Release copy lands one cycle after the release
      release_prev     <= epoch_ctl.release_valid;
      release_idx_prev <= epoch_ctl.release_idx;
      if (release_prev) begin
        cfg.bank[release_idx_prev] <= cfg.bank[!release_idx_prev];
      end

      // Epoch commands and shadow writes, one per frame
      cmd_gap <= (cmd_gap < FRAME_CYCLES) ? cmd_gap + 1 : cmd_gap;

      // A timestamp reset taken in the release cycle brings the released
      // index straight back, while its old horizon is still in the tree
      if (cmd_gap >= FRAME_CYCLES && epoch_ctl.release_valid && $urandom_range(0, 2) == 0) begin
        cmd_gap <= 1;
        cmd_epoch.ts_reset <= 1'b1;
      end else if (cmd_gap >= FRAME_CYCLES && !release_prev && $urandom_range(0, 199) == 0) begin
        cmd_gap <= 1;
        case ($urandom_range(
            0, 2
        ))
          0: cmd_epoch.ts_reset <= 1'b1;
          1: begin
            cmd_epoch.switch_valid <= 1'b1;
            cmd_epoch.switch_at    <= time_bus[TS_W-1:0] + ts_t'($urandom_range(64, 600));
          end
          default: begin
            if (!epoch_ctl.shadow_lock) begin
              cfg.bank[!time_info.cur_idx] <= random_bank();
            end
          end
        endcase
      end

      // VALIDATEs with the occasional lost tag, and REJECTs, one command per
      // frame. REJECTs mostly name one of the last few tags.
      val_gap <= (val_gap < FRAME_CYCLES) ? val_gap + 1 : val_gap;
      if (val_gap >= FRAME_CYCLES && $urandom_range(0, 4) == 0) begin
        val_gap   <= 1;
        rej.valid <= 1'b1;
        rej.tag   <= ($urandom_range(0, 7) == 0) ? TAG_W'($urandom) :
                                                   tag_expected - TAG_W'($urandom_range(1, 6));
      end else if (val_gap >= FRAME_CYCLES && time_info.now >= tsx_t'(STAMP_AGE) &&
                   $urandom_range(0, 3) == 0) begin
        logic [TAG_W-1:0] lost;
        lost = ($urandom_range(0, 9) == 0) ? TAG_W'($urandom_range(1, 5)) : '0;
        val_gap          <= 1;
        cmd_val.valid    <= 1'b1;
        cmd_val.vsrc     <= 1'($urandom);
        cmd_val.phase    <= PHASE_W'($urandom);
        cmd_val.lost_cnt <= lost;
        cmd_val.tag      <= tag_expected + lost;
        cmd_val.stamp    <= time_info.now - tsx_t'(STAMP_AGE);
        tag_expected     <= tag_expected + lost + 1'b1;
      end

      // Strip prompt pulses
      if (time_info.now > tsx_t'(4) && $urandom_range(0, 15) == 0) begin
        prompt <= NUM_SG'($urandom);
      end
    end
  end

endmodule
