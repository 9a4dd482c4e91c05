// Random-stimulus simulation of the match-core checks under Verilator
module mel_mb_sim
  import mel_pkg::*;
#(
    parameter int unsigned CYCLES = 200000
);

  logic clk;
  logic rst_n;

  // The harness resets the core in its first cycle only
  assign rst_n = u_formal.started_q;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Harness with every check, its free constants drawn at start
  logic     wr_valid;
  logic     wr_drop;
  tsx_t     wr_t;
  logic     wr_epoch;
  bcast_t   bcast;
  horizon_t horizon;
  release_t release_req;
  logic     cp_ready;
  logic     pending_bcast;

  mel_match_buffer_formal u_formal (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_i          (now),
      .wr_valid_i     (wr_valid),
      .wr_drop_i      (wr_drop),
      .wr_t_i         (wr_t),
      .wr_epoch_i     (wr_epoch),
      .bcast_i        (bcast),
      .horizon_i      (horizon),
      .release_i      (release_req),
      .cp_ready_i     (cp_ready),
      .pending_bcast_i(pending_bcast)
  );

  // Reach of the run
  int unsigned cycle;
  int unsigned copies;
  int unsigned markers;
  int unsigned expiries;
  int unsigned drops;
  int unsigned far_claims;
  logic [31:0] far_draw;
  tsx_t        now;

  initial begin
    wr_valid      = 1'b0;
    wr_drop       = 1'b0;
    wr_t          = '0;
    wr_epoch      = 1'b0;
    bcast         = '0;
    horizon       = '0;
    release_req   = '0;
    cp_ready      = 1'b0;
    pending_bcast = 1'b0;
    now           = tsx_t'($urandom);
    load          = 10;
    cycle         = 0;
    copies        = 0;
    markers       = 0;
    expiries      = 0;
    drops         = 0;
    far_claims    = 0;
    far_draw      = 32'h5eed_0001;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      copies   <= copies + 32'(u_formal.copy_out);
      markers  <= markers + 32'(u_formal.marker_out);
      expiries <= expiries + 32'(u_formal.expired);
      drops    <= drops + 32'(u_formal.overflow);
      far_claims <= far_claims + 32'((u_formal.far_window & u_formal.dut.match_now) != '0);
    end
    if (cycle == CYCLES) begin
      $display(
          "mel_mb_sim: %0d cycles, %0d copies, %0d markers, %0d expiries, %0d drops, %0d far claims of the watched slot, pending entry %0s",
          CYCLES, copies, markers, expiries, drops, far_claims,
          u_formal.pending_stored_q ? (u_formal.pending_compared_q ? "matched" : "stored") : "not written");
      $finish;
    end
  end

  // The pending window opens a quarter into the run, where the current tick
  // reaches its start.
  // Drive on the rising edge from the state the harness takes into the next
  // cycle, because its assumptions are checked on settled values. The first
  // edge ends the reset cycle, so the next state is the reset state.
  localparam int unsigned CREDIT_W = $clog2(MATCH_Q_DEPTH + 1);

  logic                       pending_epoch;
  tsx_t                       pending_start;
  logic                       pending_open;
  logic        [CREDIT_W-1:0] credits_next;
  int unsigned                load;

  assign pending_epoch = u_formal.pending_epoch;
  assign pending_start = u_formal.pending_start;
  assign pending_open = !rst_n || (!u_formal.pending_sent_q && !pending_bcast);
  assign credits_next = !rst_n ? CREDIT_W'(MATCH_Q_DEPTH) :
      u_formal.credits_q - CREDIT_W'(bcast.valid) + CREDIT_W'(u_formal.credit);

  always @(posedge clk) begin
    now <= now + 1'b1;
    if (cycle == 0) begin
      now <= pending_start - tsx_t'(CYCLES / 4);
    end
    pending_bcast <= 1'b0;
    bcast         <= '0;
    release_req   <= '0;
    cp_ready      <= ($urandom_range(0, 9) < 7);

    // Hits at a load that changes every 1,000 cycles, some inside the
    // pending window
    if (cycle % 1000 == 0) begin
      load <= $urandom_range(2, 60);
    end
    wr_valid <= ($urandom_range(0, 99) < load);
    wr_drop  <= ($urandom_range(0, 19) == 0);
    wr_epoch <= 1'($urandom);
    wr_t     <= now - tsx_t'($urandom_range(0, 64));
    if (pending_open && cycle > CYCLES / 4 && $urandom_range(0, 3) == 0) begin
      wr_epoch <= pending_epoch;
      wr_t     <= pending_start + tsx_t'($urandom_range(0, 32'(u_formal.pending_width)));
    end

    // Far marks in any cycle, half of them for the watched slot. They draw
    // from their own register, so the other stimulus stays as it was.
    far_draw <= {far_draw[30:0], far_draw[31] ^ far_draw[21] ^ far_draw[1] ^ far_draw[0]};
    if (far_draw[3:0] == '0) begin
      bcast.far_mark[far_draw[4] ? u_formal.far_slot_q : SLOT_W'(far_draw[8:5])][far_draw[9]] <= 1'b1;
    end

    // Broadcasts only with a free credit, the pending one after a while
    if (rst_n && credits_next != '0 && $urandom_range(0, 3) == 0) begin
      bcast.valid <= 1'b1;
      bcast.slot  <= SLOT_W'($urandom);
      if (far_draw[10]) begin
        bcast.slot <= u_formal.far_slot_q;
      end
      for (int e = 0; e < 2; e++) begin
        bcast.win[e].claim <= 1'($urandom);
        bcast.win[e].far_past <= (far_draw[12 + 2 * e +: 2] == '0);
        bcast.win[e].start <= now - tsx_t'($urandom_range(0, 40));
        if (pending_open && 1'(e) == pending_epoch) begin
          bcast.win[e].start <= pending_start + tsx_t'($urandom_range(0, 40));
        end
        bcast.win[e].width <= WIN_W'($urandom_range(0, 31));
        bcast.win[e].base  <= ts_t'($urandom);
      end
      if (pending_open && cycle > CYCLES / 4 && $urandom_range(0, 49) == 0) begin
        pending_bcast                  <= 1'b1;
        bcast.win[pending_epoch].claim <= 1'b1;
        bcast.win[pending_epoch].far_past <= 1'b0;
        bcast.win[pending_epoch].start <= pending_start;
        bcast.win[pending_epoch].width <= u_formal.pending_width;
      end
    end

    // Horizon behind every window start and the pending one
    for (int e = 0; e < 2; e++) begin
      horizon.valid[e]  <= ($urandom_range(0, 19) != 0);
      horizon.time_x[e] <= now - tsx_t'($urandom_range(41, 60));
      if (pending_open && 1'(e) == pending_epoch) begin
        horizon.time_x[e] <= pending_start - tsx_t'($urandom_range(0, 200));
      end
    end

    // Rare releases, never of the pending index while it is open
    if ($urandom_range(0, 199) == 0) begin
      release_req.valid <= 1'b1;
      release_req.idx   <= 1'($urandom);
      if (pending_open) begin
        release_req.idx <= !pending_epoch;
      end
    end
  end

endmodule
