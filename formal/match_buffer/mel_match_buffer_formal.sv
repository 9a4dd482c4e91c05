// Formal harness of the match core at four entries
module mel_match_buffer_formal
  import mel_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input tsx_t     now_i,
    input logic     wr_valid_i,
    input logic     wr_drop_i,
    input tsx_t     wr_t_i,
    input logic     wr_epoch_i,
    input bcast_t   bcast_i,
    input horizon_t horizon_i,
    input release_t release_i,
    input logic     cp_ready_i,
    input logic     pending_bcast_i
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned EXP_DEPTH = 4;
  localparam int unsigned QCNT_W = $clog2(MATCH_Q_DEPTH + 1);

  // Entries are as wide as the DC payload with its fine code. The write
  // sequence number sits in the low bits, and the rest holds copies of it
  // that every copy out must bring back unchanged.
  localparam int unsigned PAYLOAD_W = PIX_ADDR_W + TOT_W + FINE_W;
  localparam int unsigned SEQ_W = 5;

  typedef logic [SEQ_W-1:0] seq_t;

  typedef struct packed {
    logic [PAYLOAD_W-SEQ_W-1:0] stamp;
    seq_t                       seq;
  } payload_t;

  function automatic payload_t payload_of(seq_t seq);
    payload_t p;
    p.stamp = (PAYLOAD_W - SEQ_W)'({~seq, seq, ~seq});
    p.seq   = seq;
    return p;
  endfunction

  function automatic logic [2:0] popcount(logic [DEPTH-1:0] bits);
    logic [2:0] n;
    n = '0;
    for (int i = 0; i < DEPTH; i++) begin
      n = n + 3'(bits[i]);
    end
    return n;
  endfunction

  // Outputs that no check reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      ne;
  ts_t                       cp_t;
  logic                      cp_epoch;
  logic     [       IDX_W:0] used;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      credit;
  logic                      full;
  logic                      stored;
  logic                      cp_valid;
  logic                      cp_marker;
  logic     [    SLOT_W-1:0] cp_slot;
  payload_t                  cp_payload;
  logic     [LOSS_CNT_W-1:0] cp_loss;
  logic                      overflow;
  logic                      expired;
  seq_t                      sequence_q;

  mel_match_buffer #(
      .payload_t(payload_t),
      .DEPTH    (DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (now_i),
      .wr_valid_i  (wr_valid_i),
      .wr_drop_i   (wr_drop_i),
      .wr_payload_i(payload_of(sequence_q)),
      .wr_t_i      (wr_t_i),
      .wr_epoch_i  (wr_epoch_i),
      .wr_stored_o (stored),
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
      .full_o      (full),
      .used_o      (used)
  );

  // Reset in the first cycle only
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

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

  // Every stored hit gets the next sequence number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q <= '0;
    end else if (dut.write_en) begin
      sequence_q <= sequence_q + 1'b1;
    end
  end

  // Shadow of the places
  // Each place keeps the sequence number of its hit and its age rank among
  // the valid entries, 0 for the oldest. A free moves every younger entry
  // down by one, and a write comes in behind all that stay.
  seq_t             place_seq_q[DEPTH];
  logic [IDX_W-1:0] age_rank_q [DEPTH];
  logic [IDX_W-1:0] kept_count;
  logic [IDX_W-1:0] freed_older[DEPTH];

  // A write needs an open place, so at most DEPTH - 1 entries stay
  assign kept_count = IDX_W'(popcount(dut.entry_valid_q & ~dut.free_now));

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      freed_older[i] = '0;
      for (int j = 0; j < DEPTH; j++) begin
        freed_older[i] = freed_older[i] + IDX_W'(dut.free_now[j] && age_rank_q[j] < age_rank_q[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (dut.write_place[i]) begin
        place_seq_q[i] <= sequence_q;
        age_rank_q[i]  <= kept_count;
      end else begin
        age_rank_q[i] <= age_rank_q[i] - freed_older[i];
      end
    end
  end

  function automatic logic written_before(logic [IDX_W-1:0] i, logic [IDX_W-1:0] j);
    return age_rank_q[i] < age_rank_q[j];
  endfunction

  // Copier stages seen from outside: the sequence number of the hit in stage
  // B and in the output register
  seq_t b_seq_q;
  seq_t out_seq_q;

  always_ff @(posedge clk) begin
    if (dut.issue_copy) begin
      b_seq_q <= place_seq_q[dut.copy_index];
    end
    if (dut.b_advance && !dut.b_marker_q) begin
      out_seq_q <= b_seq_q;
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

  // A dead entry that the harness sees unheld must be gone a cycle later
  logic watch_free_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_free_due_q <= 1'b0;
    end else begin
      watch_free_due_q <= dut.entry_valid_q[watch_q] && dut.entry_dead_q[watch_q] &&
          (pending_q == '0) && !dut.write_place[watch_q];
    end
  end

  // Expected markers, one per vector with a match or a loss
  logic [           2:0] exp_copies_q [EXP_DEPTH];
  logic [    SLOT_W-1:0] exp_slot_q   [EXP_DEPTH];
  logic [LOSS_CNT_W-1:0] exp_loss_q   [EXP_DEPTH];
  logic [           1:0] exp_rd_q;
  logic [           1:0] exp_wr_q;
  logic [           2:0] exp_count_q;
  logic [           2:0] copies_q;
  logic                  exp_push;
  logic [           2:0] push_copies;
  logic                  copied_any_q;

  assign exp_push = dut.queue_push && dut.st4_ne_q;
  assign push_copies = 3'(dut.st4_match_q[0]) + 3'(dut.st4_match_q[1]) +
      3'(dut.st4_match_q[2]) + 3'(dut.st4_match_q[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_rd_q     <= '0;
      exp_wr_q     <= '0;
      exp_count_q  <= '0;
      copies_q     <= '0;
      copied_any_q <= 1'b0;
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
        copies_q     <= copies_q + 1'b1;
        copied_any_q <= 1'b1;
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
  logic        [      2:0] silent_free;
  logic        [      2:0] dead_unclaimed;
  logic        [      6:0] owed;
  logic        [      2:0] live_unclaimed;

  assign silent_free = popcount(dut.free_now & ~copied_q);
  assign dead_unclaimed = 3'(dut.entry_valid_q[0] && dut.entry_dead_q[0] && !dut.entry_claimed_q[0]) +
      3'(dut.entry_valid_q[1] && dut.entry_dead_q[1] && !dut.entry_claimed_q[1]) +
      3'(dut.entry_valid_q[2] && dut.entry_dead_q[2] && !dut.entry_claimed_q[2]) +
      3'(dut.entry_valid_q[3] && dut.entry_dead_q[3] && !dut.entry_claimed_q[3]);
  assign live_unclaimed = popcount(dut.entry_valid_q & ~dut.entry_dead_q & ~dut.entry_claimed_q);
  assign owed = 7'(expired) + 7'(dut.backlog_q) + 7'(dut.release_count_q) +
      7'(dut.group_count_q[0]) + 7'(dut.release_write_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied_q     <= '0;
      unreported_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (dut.write_place[i]) begin
          copied_q[i] <= 1'b0;
        end else if (dut.b_advance && !dut.b_marker_q && dut.b_index_q == IDX_W'(i)) begin
          copied_q[i] <= 1'b1;
        end
      end
      unreported_q <= unreported_q + 7'(silent_free) - 7'(expired);
    end
  end

  // Pending window
  // A free constant window of one epoch index stands for a validation that
  // the table holds. Until its broadcast reaches the core, the table keeps the
  // horizon of that index at or before the window start and does not release
  // the index. The watched entry, if written inside the window before then,
  // must stay stored and alive until the compare and be matched by it.
  tsx_t             pending_start;
  logic [WIN_W-1:0] pending_width;
  logic             pending_epoch;
  logic [IDX_W-1:0] pending_index;
  logic             pending_sent_q;
  logic             pending_compared_q;
  logic             pending_stored_q;
  tsx_t             pending_time_q;
  logic             pending_compare;
  logic             pending_write;

  always_ff @(posedge clk) begin
    pending_start <= pending_start;
    pending_width <= pending_width;
    pending_epoch <= pending_epoch;
    pending_index <= pending_index;
  end

  // Until the compare, the window start is less than FAR_AGE old or lies
  // far enough ahead that no time in the window can turn far
  function automatic logic near_start(tsx_t now);
    tsx_t age;
    age = now - pending_start;
    return (age < tsx_t'(FAR_AGE)) || (age >= tsx_t'(2 ** (TSX_W - 1) + 2 ** WIN_W));
  endfunction

  assign pending_compare = pending_sent_q && !pending_compared_q;
  assign pending_write = dut.write_en && (dut.write_index == pending_index) && !pending_sent_q &&
      (wr_epoch_i == pending_epoch) && tsx_in_window(
      wr_t_i, pending_start, pending_width
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_sent_q     <= 1'b0;
      pending_compared_q <= 1'b0;
      pending_stored_q   <= 1'b0;
      pending_time_q     <= '0;
    end else begin
      pending_sent_q     <= pending_sent_q || pending_bcast_i;
      pending_compared_q <= pending_sent_q;
      if (pending_write) begin
        pending_stored_q <= 1'b1;
        pending_time_q   <= wr_t_i;
      end
    end
  end

  always_comb begin
    if (rst_n && pending_bcast_i) begin
      assume (bcast_i.valid && !pending_sent_q);
      assume (bcast_i.win[pending_epoch].claim);
      assume (bcast_i.win[pending_epoch].start == pending_start);
      assume (bcast_i.win[pending_epoch].width == pending_width);
    end
    if (rst_n && pending_bcast_i) begin
      assume (!bcast_i.win[pending_epoch].far_past);
    end
    if (rst_n && !pending_sent_q) begin
      assume (near_start(now_i));
      assume (!(release_i.valid && release_i.idx == pending_epoch));
      if (horizon_i.valid[pending_epoch]) begin
        assume (tsx_t'(pending_start - horizon_i.time_x[pending_epoch]) < tsx_t'(2 ** 16));
      end
    end
  end

  // Far candidates of a watched slot
  // A far mark of the slot and an index notes which places of that index
  // hold an entry that is not far, and a write to a place takes it out. The
  // slot is an arbitrary constant like the watched entry. The core keeps no
  // reset on its candidate bits, so we compare ours only on valid places.
  logic [SLOT_W-1:0] far_slot_q;
  logic [ DEPTH-1:0] far_marked_q;
  logic [ DEPTH-1:0] far_at_mark_q;
  logic [ DEPTH-1:0] far_window;

  always_ff @(posedge clk) begin
    far_slot_q <= far_slot_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_marked_q  <= '0;
      far_at_mark_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (dut.write_place[i]) begin
          far_marked_q[i]  <= 1'b0;
          far_at_mark_q[i] <= 1'b0;
        end else if (dut.bcast_q.far_mark[far_slot_q][dut.entry_epoch_q[i]]) begin
          far_marked_q[i]  <= dut.entry_valid_q[i];
          far_at_mark_q[i] <= dut.entry_far_q[i];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      far_window[i] = dut.bcast_q.valid && (dut.bcast_q.slot == far_slot_q) &&
          dut.bcast_q.win[dut.entry_epoch_q[i]].claim &&
          dut.bcast_q.win[dut.entry_epoch_q[i]].far_past;
    end
  end

  // Induction invariants
  // The shadow ranks of the valid entries are distinct and agree with the
  // core's age matrix, payloads follow the shadow sequence numbers, and every
  // broadcast in flight holds one credit. The copier state is compared with
  // the list of outstanding vectors that the expected markers describe.
  localparam int unsigned OWED_MAX = 12;

  logic [2:0] valid_count;
  logic [3:0] credit_sum;
  logic       cp_copy;
  logic       cp_mark;
  logic       b_copy;
  logic       b_mark;
  logic [2:0] first_remaining;
  logic [2:0] second_remaining;

  always_comb begin
    valid_count = popcount(dut.entry_valid_q);
    credit_sum = 4'(credits_q) + 4'(dut.bcast_q.valid) + 4'(dut.st2_valid_q) +
        4'(dut.st3_valid_q) + 4'(dut.st4_valid_q) + 4'(dut.queue_count_q) + 4'(credit);
    cp_copy = cp_valid && !cp_marker;
    cp_mark = cp_valid && cp_marker;
    b_copy = dut.b_valid_q && !dut.b_marker_q;
    b_mark = dut.b_valid_q && dut.b_marker_q;
    first_remaining = popcount(dut.queue_match_q[dut.queue_rd_q]);
    second_remaining = popcount(dut.queue_match_q[!dut.queue_rd_q]);
  end

  // Outstanding vectors in marker order: the marker in the output register,
  // the marker in stage B, then the queued vectors with a match or a loss
  logic [           2:0] model_count;
  logic [           3:0] model_copies  [EXP_DEPTH];
  logic [    SLOT_W-1:0] model_slot    [EXP_DEPTH];
  logic [LOSS_CNT_W-1:0] model_loss    [EXP_DEPTH];
  logic                  head_vector;
  logic                  second_vector;
  logic [           1:0] exp_index     [EXP_DEPTH];

  always_comb begin
    model_count = '0;
    for (int j = 0; j < EXP_DEPTH; j++) begin
      model_copies[j] = '0;
      model_slot[j]   = '0;
      model_loss[j]   = '0;
      exp_index[j]    = exp_rd_q + 2'(j);
    end
    head_vector   = (dut.queue_count_q != '0) && dut.queue_ne_q[dut.queue_rd_q];
    second_vector = (dut.queue_count_q == QCNT_W'(2)) && dut.queue_ne_q[!dut.queue_rd_q];
    if (cp_mark) begin
      model_copies[0] = 4'(copies_q);
      model_slot[0]   = cp_slot;
      model_loss[0]   = cp_loss;
      model_count     = 3'd1;
    end
    if (b_mark) begin
      model_copies[2'(model_count)] = (model_count == '0) ? 4'(copies_q) + 4'(cp_copy) : '0;
      model_slot[2'(model_count)]   = dut.b_slot_q;
      model_loss[2'(model_count)]   = dut.b_loss_q;
      model_count                   = model_count + 1'b1;
    end
    if (head_vector) begin
      model_copies[2'(model_count)] = 4'(first_remaining);
      if (model_count == '0) begin
        model_copies[2'(model_count)] = 4'(copies_q) + 4'(cp_copy) + 4'(b_copy) + 4'(first_remaining);
      end else if (cp_mark && !b_mark) begin
        model_copies[2'(model_count)] = 4'(b_copy) + 4'(first_remaining);
      end
      model_slot[2'(model_count)] = dut.queue_slot_q[dut.queue_rd_q];
      model_loss[2'(model_count)] = dut.queue_loss_q[dut.queue_rd_q];
      model_count                 = model_count + 1'b1;
    end
    if (second_vector) begin
      model_copies[2'(model_count)] = 4'(second_remaining);
      model_slot[2'(model_count)]   = dut.queue_slot_q[!dut.queue_rd_q];
      model_loss[2'(model_count)]   = dut.queue_loss_q[!dut.queue_rd_q];
      model_count                   = model_count + 1'b1;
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
      assert (!(dut.free_now[watch_q] && watch_held != '0));
      assert (!(dut.write_place[watch_q] && watch_held != '0));

      // and one that nothing holds any more is freed at once
      assert (!watch_free_due_q || !dut.entry_valid_q[watch_q]);
      assert (pending_q == 3'(dut.st2_match_q[watch_q]) + 3'(dut.st3_match_q[watch_q]) +
              3'(dut.st4_match_q[watch_q]) + 3'(dut.queue_match_q[0][watch_q]) +
              3'(dut.queue_match_q[1][watch_q]) + 3'(b_copy && dut.b_index_q == watch_q));
`endif

`ifdef CHECK_INVARIANTS
      // places, ages, counts and credits
      assert (dut.count_q == valid_count);
      assert (full == ((dut.entry_valid_q & ~dut.free_now) == '1));
      assert (stored == (wr_valid_i && !wr_drop_i && !full));
      for (int i = 0; i < DEPTH; i++) begin
        assert (!dut.entry_valid_q[i] || 3'(age_rank_q[i]) < dut.count_q);
        assert (!dut.entry_valid_q[i] || (dut.entry_payload_q[i] == payload_of(place_seq_q[i])));
        for (int j = 0; j < DEPTH; j++) begin
          if (i != j && dut.entry_valid_q[i] && dut.entry_valid_q[j]) begin
            assert (age_rank_q[i] != age_rank_q[j]);
            assert (dut.older_than[j][i] == written_before(IDX_W'(i), IDX_W'(j)));
          end
        end
      end
      assert ((dut.entry_claimed_q & ~dut.entry_valid_q) == '0);
      assert ((dut.entry_dead_q & ~dut.entry_valid_q) == '0);
      assert ((dut.entry_far_q & ~dut.entry_valid_q) == '0);
      assert ((dut.held & ~dut.entry_claimed_q) == '0);
      assert (credit_sum == 4'(MATCH_Q_DEPTH));
      assert (dut.bcast_q.valid == bcast_delay_q[0]);
      assert (dut.st2_valid_q == bcast_delay_q[1]);
      assert (dut.st3_valid_q == bcast_delay_q[2]);
      assert (dut.st4_valid_q == bcast_delay_q[3]);

      // match pipeline and queue
      assert (dut.st2_valid_q || dut.st2_match_q == '0);
      assert (dut.st3_valid_q || dut.st3_match_q == '0);
      assert (dut.st4_valid_q || (dut.st4_match_q == '0 && !dut.st4_ne_q));
      assert (dut.st3_any_q == (dut.st3_match_q != '0));
      assert (dut.st4_match_q == '0 || dut.st4_ne_q);
      assert (dut.queue_count_q <= QCNT_W'(MATCH_Q_DEPTH));
      assert (dut.queue_wr_q == dut.queue_rd_q + 1'(dut.queue_count_q));
      assert (dut.queue_count_q != '0 || dut.queue_match_q[dut.queue_rd_q] == '0);
      assert (dut.queue_count_q == QCNT_W'(2) || dut.queue_match_q[!dut.queue_rd_q] == '0);
      assert (dut.queue_ne_q[dut.queue_rd_q] || dut.queue_match_q[dut.queue_rd_q] == '0);
      assert (dut.queue_ne_q[!dut.queue_rd_q] || dut.queue_match_q[!dut.queue_rd_q] == '0);

      // copier stages
      assert (!b_copy || (dut.entry_claimed_q[dut.b_index_q] && head_vector));
      assert (!b_copy || !dut.queue_match_q[dut.queue_rd_q][dut.b_index_q]);
      assert (!b_copy || dut.b_slot_q == dut.queue_slot_q[dut.queue_rd_q]);
      assert (!cp_copy || b_mark || head_vector);
      assert (!cp_copy || cp_slot == (b_mark ? dut.b_slot_q : dut.queue_slot_q[dut.queue_rd_q]));
      assert (!cp_copy || cp_loss == '0);
      for (int i = 0; i < DEPTH; i++) begin
        assert (!(b_copy && dut.queue_match_q[dut.queue_rd_q][i]) ||
                written_before(dut.b_index_q, IDX_W'(i)));
      end
      assert (!b_copy || b_seq_q == place_seq_q[dut.b_index_q]);
      assert (!cp_copy || cp_payload == payload_of(out_seq_q));

      // expected markers against the outstanding vectors
      assert (exp_count_q == model_count);
      assert (exp_wr_q == exp_rd_q + 2'(exp_count_q));
      assert (copied_any_q == (copies_q != '0));
      assert (exp_count_q != '0 || copies_q == '0);
      for (int j = 0; j < EXP_DEPTH; j++) begin
        assert (3'(j) >= exp_count_q || 4'(exp_copies_q[exp_index[j]]) == model_copies[j]);
        assert (3'(j) >= exp_count_q || exp_copies_q[exp_index[j]] <= 3'(DEPTH));
        assert (3'(j) >= exp_count_q || exp_slot_q[exp_index[j]] == model_slot[j]);
        assert (3'(j) >= exp_count_q || exp_loss_q[exp_index[j]] == model_loss[j]);
      end
`endif

`ifdef CHECK_PENDING
      // an entry inside a pending window is neither freed nor killed before
      // the compare, and the compare matches it
      assert (!(pending_stored_q && !pending_compared_q) ||
              (dut.entry_valid_q[pending_index] && !dut.entry_dead_q[pending_index] &&
               !dut.entry_far_q[pending_index] &&
               dut.entry_epoch_q[pending_index] == pending_epoch &&
               dut.entry_time_q[pending_index] == pending_time_q));
      assert (!(pending_stored_q && !pending_compared_q) || near_start(dut.now_q));
      assert (!(pending_stored_q && pending_compare) || dut.match_now[pending_index]);

      // what the table keeps from the watched window until the compare
      assert (!pending_compared_q || pending_sent_q);
      assert (!pending_stored_q || tsx_in_window(pending_time_q, pending_start, pending_width));
      assert (pending_compared_q || !(dut.release_q.valid && dut.release_q.idx == pending_epoch));
      assert (pending_compared_q || !dut.horizon_q.valid[pending_epoch] ||
              (tsx_t'(pending_start - dut.horizon_q.time_x[pending_epoch]) < tsx_t'(2 ** 16)));
`endif

`ifdef CHECK_FAR
      // a far window claims only entries that its mark found stored and not
      // far, with no write to their place since
      for (int i = 0; i < DEPTH; i++) begin
        assert (!(far_window[i] && dut.match_now[i]) || (far_marked_q[i] && !far_at_mark_q[i]));
        assert (!dut.entry_valid_q[i] ||
                (dut.far_candidate_q[far_slot_q][i] == (far_marked_q[i] && !far_at_mark_q[i])));
      end
`endif

`ifdef CHECK_EXPIRE
      // every unclaimed entry that dies is reported exactly once
      assert (unreported_q + signed'({4'b0, dead_unclaimed}) == signed'(owed));
      assert (!dut.backlog_sum[dut.BACKLOG_W]);

      // claims end in a copy, and reports still owed stay few
      for (int i = 0; i < DEPTH; i++) begin
        assert (!copied_q[i] || !dut.entry_valid_q[i] || dut.entry_claimed_q[i]);
        assert (!dut.entry_claimed_q[i] || copied_q[i] || dut.held[i] ||
                (b_copy && dut.b_index_q == IDX_W'(i)));
      end
      assert (owed + 7'(live_unclaimed) <= 7'(OWED_MAX));
      assert (4'(dut.group_count_q[0]) <= 4'(DEPTH));
      assert (4'(dut.release_count_q) <= 4'(DEPTH + 1));
`endif

`ifdef CHECK_COPY
      // the copier takes the oldest remaining match of its vector
      assert (!dut.issue_copy || (dut.copy_found && dut.remaining[dut.copy_index]));
      for (int j = 0; j < DEPTH; j++) begin
        assert (!(dut.issue_copy && dut.remaining[j] && written_before(IDX_W'(j), dut.copy_index)));
      end

      // the whole entry comes back with its copy
      assert (!(copy_out && cp_payload != payload_of(out_seq_q)));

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
  logic [DEPTH-1:0] far_in_window;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      far_in_window[i] = far_window[i] && dut.entry_valid_q[i] && !dut.entry_dead_q[i] &&
          tsx_in_window(dut.entry_time_q[i], dut.bcast_q.win[dut.entry_epoch_q[i]].start,
                        dut.bcast_q.win[dut.entry_epoch_q[i]].width);
    end
  end

  // Reach from reset
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // copier
      cover (marker_out && copies_q == 3'(DEPTH));
      cover (marker_out && copies_q == '0 && cp_loss != '0);
      cover (dut.queue_count_q == QCNT_W'(MATCH_Q_DEPTH) && dut.b_valid_q && !dut.b_marker_q);
      cover (dut.issue_copy && (dut.remaining & ((4'(1) << dut.copy_index) - 4'(1))) != '0);
      cover (cp_valid && !cp_marker && !cp_ready_i && b_copy);

      // frees around held entries and drop records
      cover (dut.free_now != '0 && dut.queue_count_q != '0);
      cover (dut.free_now != '0 && (dut.entry_dead_q & dut.held) != '0);
      cover (dut.free_now != '0 && dut.write_en && dut.free_now[dut.write_index]);
      cover (dut.drop_en && !dut.drop_open);

      // far entries and records
      cover (dut.scan_kill && dut.entry_far_q[dut.scan_q] && !dut.scan_before);
      cover (dut.match_now != '0 && (dut.match_now & dut.entry_far_q) != '0);
      cover (dut.overlap != '0 && (dut.st2_open_q & dut.overlap) != '0);

      // far windows of the watched slot, claiming a candidate and passing
      // over an entry written after the mark and one far at the mark
      cover ((far_in_window & dut.match_now) != '0);
      cover ((far_in_window & ~far_marked_q & ~dut.match_now) != '0);
      cover ((far_in_window & far_marked_q & far_at_mark_q & ~dut.match_now) != '0);

      // pending window, at its inclusive start and with the buffer full
      cover (pending_stored_q && pending_compare && dut.horizon_q.valid[pending_epoch] &&
             dut.horizon_q.time_x[pending_epoch] == pending_time_q);
      cover (pending_stored_q && pending_compare && dut.count_q == 3'(DEPTH));

      // expiry reports
      cover (dut.scan_expire);
      cover (dut.group_count_q[0] >= 2 && dut.backlog_q != '0);
      cover (dut.release_write_q);
      cover (dut.backlog_q >= 3);
    end
  end
`endif

endmodule
