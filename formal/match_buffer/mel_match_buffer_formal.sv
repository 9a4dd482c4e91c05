// Formal harness of the match core at four entries
module mel_match_buffer_formal
  import mel_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     wr_valid_i,
    input logic     wr_drop_i,
    input tsx_t     wr_t_i,
    input logic     wr_epoch_i,
    input bcast_t   bcast_i,
    input horizon_t horizon_i,
    input release_t release_i,
    input logic     cp_ready_i
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned EXP_DEPTH = 4;
  localparam int unsigned QCNT_W = $clog2(MATCH_Q_DEPTH + 1);

  typedef logic [4:0] payload_t;

  logic                      ne;
  logic                      credit;
  logic                      cp_valid;
  logic                      cp_marker;
  logic     [    SLOT_W-1:0] cp_slot;
  payload_t                  cp_payload;
  ts_t                       cp_t;
  logic                      cp_epoch;
  logic     [LOSS_CNT_W-1:0] cp_loss;
  logic                      overflow;
  logic                      expired;
  logic     [       IDX_W:0] used;
  payload_t                  sequence_q;

  mel_match_buffer #(
      .payload_t(payload_t),
      .DEPTH    (DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid_i  (wr_valid_i),
      .wr_drop_i   (wr_drop_i),
      .wr_payload_i(sequence_q),
      .wr_t_i      (wr_t_i),
      .wr_epoch_i  (wr_epoch_i),
      .bcast_i     (bcast_i),
      .horizon_i   (horizon_i),
      .release_i   (release_i),
      .ne_o        (ne),
      .credit_o    (credit),
      .cp_valid_o  (cp_valid),
      .cp_ready_i  (cp_ready_i),
      .cp_marker_o (cp_marker),
      .cp_slot_o   (cp_slot),
      .cp_payload_o(cp_payload),
      .cp_t_o      (cp_t),
      .cp_epoch_o  (cp_epoch),
      .cp_loss_o   (cp_loss),
      .overflow_o  (overflow),
      .expired_o   (expired),
      .used_o      (used)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // Table credit rule
  logic [QCNT_W-1:0] credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= QCNT_W'(MATCH_Q_DEPTH);
    end else begin
      credits_q <= credits_q - QCNT_W'(bcast_i.valid) + QCNT_W'(credit);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!bcast_i.valid || credits_q != '0);
    end
  end

  // Every stored hit gets the next sequence number as payload, so buffer
  // order is sequence order and the five bits wrap safely over four entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q <= '0;
    end else if (dut.write_en) begin
      sequence_q <= sequence_q + 1'b1;
    end
  end

  // Watched entry
  // The index is an arbitrary constant because the register has no reset and
  // only reloads itself. We count the matches of that entry still waiting to
  // be copied, from the compare until the copy leaves stage B.
  logic [IDX_W-1:0] watch_q;
  logic [      2:0] pending_q;
  logic             watch_loaded;
  logic [      2:0] watch_held;
  logic             copy_out;
  logic             marker_out;

  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  assign watch_loaded = dut.b_advance && !dut.b_marker_q && (dut.b_index_q == watch_q);
  assign watch_held   = pending_q - 3'(watch_loaded);
  assign copy_out     = cp_valid && cp_ready_i && !cp_marker;
  assign marker_out   = cp_valid && cp_ready_i && cp_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= watch_held + 3'(dut.match_now[watch_q]);
    end
  end

  // Expected markers, one per vector with a match or a loss
  logic     [           2:0] exp_copies_q   [EXP_DEPTH];
  logic     [    SLOT_W-1:0] exp_slot_q     [EXP_DEPTH];
  logic     [LOSS_CNT_W-1:0] exp_loss_q     [EXP_DEPTH];
  logic     [           1:0] exp_rd_q;
  logic     [           1:0] exp_wr_q;
  logic     [           2:0] exp_count_q;
  logic     [           2:0] copies_q;
  logic                      exp_push;
  logic     [           2:0] push_copies;
  payload_t                  last_payload_q;
  payload_t                  payload_step;
  logic                      copied_any_q;

  assign exp_push = dut.queue_push && dut.st4_ne_q;
  assign payload_step = cp_payload - last_payload_q;
  assign push_copies = 3'(dut.st4_match_q[0]) + 3'(dut.st4_match_q[1]) +
      3'(dut.st4_match_q[2]) + 3'(dut.st4_match_q[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_rd_q       <= '0;
      exp_wr_q       <= '0;
      exp_count_q    <= '0;
      copies_q       <= '0;
      last_payload_q <= '0;
      copied_any_q   <= 1'b0;
    end else begin
      if (exp_push) begin
        exp_copies_q[exp_wr_q] <= push_copies;
        exp_slot_q[exp_wr_q]   <= dut.st4_slot_q;
        exp_loss_q[exp_wr_q]   <= dut.push_loss;
        exp_wr_q               <= exp_wr_q + 1'b1;
      end
      if (marker_out) begin
        exp_rd_q <= exp_rd_q + 1'b1;
      end
      exp_count_q <= exp_count_q + 3'(exp_push) - 3'(marker_out);

      if (copy_out) begin
        copies_q       <= copies_q + 1'b1;
        last_payload_q <= cp_payload;
        copied_any_q   <= 1'b1;
      end else if (marker_out) begin
        copies_q     <= '0;
        copied_any_q <= 1'b0;
      end
    end
  end

  // Delayed broadcast for the ne latency
  logic [NE_LATENCY-1:0] bcast_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_delay_q <= '0;
    end else begin
      bcast_delay_q <= {bcast_delay_q[NE_LATENCY-2:0], bcast_i.valid};
    end
  end

  // Expiry accounting
  // An entry freed without ever reaching the copier died unclaimed. The frees
  // minus the expired_o pulses so far, plus the dead unclaimed entries still
  // stored, must equal the reports that the core still owes.
  logic        [DEPTH-1:0] copied_q;
  logic signed [      6:0] unreported_q;
  logic                    silent_free;
  logic        [      2:0] dead_unclaimed;
  logic        [      6:0] owed;

  assign silent_free = dut.free_en && !copied_q[dut.head_q];
  assign dead_unclaimed = 3'(dut.entry_valid_q[0] && dut.entry_dead_q[0] && !dut.entry_claimed_q[0]) +
      3'(dut.entry_valid_q[1] && dut.entry_dead_q[1] && !dut.entry_claimed_q[1]) +
      3'(dut.entry_valid_q[2] && dut.entry_dead_q[2] && !dut.entry_claimed_q[2]) +
      3'(dut.entry_valid_q[3] && dut.entry_dead_q[3] && !dut.entry_claimed_q[3]);
  assign owed = 7'(expired) + 7'(dut.backlog_q) + 7'(dut.release_count_q) +
      7'(dut.group_count_q[0]) + 7'(dut.release_write_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied_q     <= '0;
      unreported_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (dut.write_en && dut.tail_q == IDX_W'(i)) begin
          copied_q[i] <= 1'b0;
        end else if (dut.b_advance && !dut.b_marker_q && dut.b_index_q == IDX_W'(i)) begin
          copied_q[i] <= 1'b1;
        end
      end
      unreported_q <= unreported_q + 7'(silent_free) - 7'(expired);
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef CHECK_QUEUE
      // match queue never overflows under the credit rule
      assert (!(dut.queue_push && !dut.queue_pop && dut.queue_count_q == QCNT_W'(MATCH_Q_DEPTH)));

      // ne answers exactly NE_LATENCY cycles after the broadcast
      assert (dut.st4_valid_q == bcast_delay_q[NE_LATENCY-1]);
`endif

`ifdef CHECK_HOLD
      // an entry held by a vector is never freed or overwritten
      assert (!(dut.free_en && dut.head_q == watch_q && watch_held != '0));
      assert (!(dut.write_en && dut.tail_q == watch_q && watch_held != '0));
`endif

`ifdef CHECK_EXPIRE
      // every unclaimed entry that dies is reported exactly once
      assert (unreported_q + signed'({4'b0, dead_unclaimed}) == signed'(owed));
      assert (!dut.backlog_sum[dut.BACKLOG_W]);
`endif

`ifdef CHECK_COPY
      // copies of one vector come in buffer order, so none twice
      assert (!(copy_out && copied_any_q && (payload_step == '0 || payload_step >= DEPTH)));

      // copies and markers only for expected vectors
      assert (!(copy_out && exp_count_q == '0));
      assert (!(copy_out && copies_q >= exp_copies_q[exp_rd_q]));
      assert (!(copy_out && cp_slot != exp_slot_q[exp_rd_q]));
      assert (!(marker_out && exp_count_q == '0));

      // the marker follows the last copy of its vector
      assert (!(marker_out && copies_q != exp_copies_q[exp_rd_q]));
      assert (!(marker_out && cp_slot != exp_slot_q[exp_rd_q]));
      assert (!(marker_out && cp_loss != exp_loss_q[exp_rd_q]));
      assert (exp_count_q <= 3'(EXP_DEPTH));
`endif
    end
  end

`ifdef COVER_REACH
  // Reach of the bounded run
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (marker_out && copies_q == 3'd3);
      cover (dut.queue_count_q == QCNT_W'(MATCH_Q_DEPTH) && dut.b_valid_q && !dut.b_marker_q);
      cover (dut.issue_copy && dut.copy_index < dut.head_q);
      cover (dut.free_en && dut.queue_count_q != '0);
      cover (dut.drop_en && !dut.drop_open);
    end
  end
`endif

endmodule
