// Match core shared by the double-column buffer and the strip group
//
// We keep every hit in place and compare all entries in parallel against each
// broadcast window of their own epoch index. An age matrix records which of
// two entries was written first, so the copier sends the matches of a vector
// in acceptance order from anywhere in the buffer, followed by a marker with
// the loss of the overlapping drop records. Entries die when the expiry
// horizon passes them or their epoch is released, and every dead entry that
// no vector or copier stage holds is freed in the next cycle.
module mel_match_buffer
  import mel_pkg::*;
#(
    parameter type payload_t = logic [15:0],
    parameter int unsigned DEPTH = DC_DEPTH,
    // The port list names its count width CNT_W, which hides the monitor
    // counter width of mel_pkg. Only the local meaning is used in this module.
    // verilator lint_off VARHIDDEN
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
    // verilator lint_on VARHIDDEN
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  tsx_t                      now_i,
    // checked hits, at most one per cycle, always taken
    input  logic                      wr_valid_i,
    input  logic                      wr_drop_i,
    input  payload_t                  wr_payload_i,
    input  tsx_t                      wr_t_i,
    input  logic                      wr_epoch_i,
    output logic                      wr_stored_o,
    // validation side, straight from the top-level wires
    input  bcast_t                    bcast_i,
    input  horizon_t                  horizon_i,
    input  release_t                  release_i,
    output logic                      ne_o,
    output logic                      credit_o,
    // copier toward the source's readout queue
    output logic                      cp_valid_o,
    input  logic                      cp_ready_i,
    output logic                      cp_marker_o,
    output logic     [    SLOT_W-1:0] cp_slot_o,
    output payload_t                  cp_payload_o,
    output ts_t                       cp_t_o,
    output logic                      cp_epoch_o,
    output logic     [LOSS_CNT_W-1:0] cp_loss_o,
    // monitor events and occupancy
    output logic                      overflow_o,
    output logic                      expired_o,
    output logic                      full_o,
    output logic     [     CNT_W-1:0] used_o
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned NUM_RECORDS = 2 * DROP_RECS_PER_EPOCH;
  localparam int unsigned REC_W = (DROP_RECS_PER_EPOCH > 1) ? $clog2(DROP_RECS_PER_EPOCH) : 1;
  localparam int unsigned QPTR_W = (MATCH_Q_DEPTH > 1) ? $clog2(MATCH_Q_DEPTH) : 1;
  localparam int unsigned QCNT_W = $clog2(MATCH_Q_DEPTH + 1);

  typedef logic [DEPTH-1:0] entry_vec_t;
  typedef logic [LOSS_CNT_W-1:0] loss_t;
  typedef logic [1:0][TS_W-1:0] base_pair_t;

  function automatic loss_t loss_add(loss_t a, loss_t b);
    logic [LOSS_CNT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[LOSS_CNT_W] ? '1 : sum[LOSS_CNT_W-1:0];
  endfunction

  function automatic logic [IDX_W-1:0] next_index(logic [IDX_W-1:0] index);
    return (index == IDX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [QPTR_W-1:0] next_queue_ptr(logic [QPTR_W-1:0] ptr);
    return (ptr == QPTR_W'(MATCH_Q_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Age of a stored time, far from ENTRY_FAR_AGE until the compare wraps
  function automatic logic turned_far(tsx_t now, tsx_t t);
    tsx_t age;
    age = now - t;
    return (age >= TSX_W'(ENTRY_FAR_AGE)) && !age[TSX_W-1];
  endfunction

  // Registered inputs
  tsx_t     now_q;
  bcast_t   bcast_q;
  horizon_t horizon_q;
  release_t release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q     <= '0;
      bcast_q   <= '0;
      horizon_q <= '0;
      release_q <= '0;
    end else begin
      now_q     <= now_i;
      bcast_q   <= bcast_i;
      horizon_q <= horizon_i;
      release_q <= release_i;
    end
  end

  // Entry storage
  payload_t entry_payload_q[DEPTH];
  tsx_t entry_time_q[DEPTH];
  entry_vec_t entry_epoch_q;
  entry_vec_t entry_valid_q;
  entry_vec_t entry_claimed_q;
  entry_vec_t entry_dead_q;
  entry_vec_t entry_far_q;
  logic [IDX_W-1:0] scan_q;
  logic [CNT_W-1:0] count_q;

  // Age matrix
  // Only the pairs i < j are stored, as "i was written before j". A write
  // makes the new entry younger than every other place, and a pair is read
  // only while both entries are valid, so the bits need no reset.
  localparam int unsigned PAIRS = DEPTH * (DEPTH - 1) / 2;

  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * DEPTH - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  logic [PAIRS-1:0] written_before_q;
  entry_vec_t older_than[DEPTH];

  // Generate loops, because a procedural loop over every pair of a 64-entry
  // buffer runs past the elaborator's unroll limit.
  for (genvar i = 0; i < DEPTH; i++) begin : g_age_row
    for (genvar j = 0; j < DEPTH; j++) begin : g_age_column
      if (j < i) begin : g_below
        assign older_than[i][j] = written_before_q[pair_index(j, i)];
      end else if (j > i) begin : g_above
        assign older_than[i][j] = !written_before_q[pair_index(i, j)];
      end else begin : g_self
        assign older_than[i][j] = 1'b0;
      end
    end
  end

  // Free places and the write place
  // A dead entry that nothing holds is freed at the end of the cycle, and a
  // hit written in that cycle may already take its place.
  entry_vec_t held;
  entry_vec_t free_now;
  entry_vec_t open_place;
  entry_vec_t write_place;
  logic open_any;
  logic [IDX_W-1:0] write_index;
  logic full;
  logic write_en;
  logic drop_en;

  assign free_now   = entry_valid_q & entry_dead_q & ~held;
  assign open_place = ~entry_valid_q | free_now;

  mel_prio_enc #(
      .WIDTH(DEPTH)
  ) u_write_enc (
      .req_i(open_place),
      .any_o(open_any),
      .idx_o(write_index)
  );

  assign full        = !open_any;
  assign write_en    = wr_valid_i && !wr_drop_i && !full;
  assign drop_en     = wr_valid_i && (wr_drop_i || full);
  assign write_place = write_en ? entry_vec_t'(1) << write_index : '0;

  // Release of an epoch index
  entry_vec_t release_kill;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      release_kill[i] = release_q.valid && (entry_epoch_q[i] == release_q.idx);
    end
  end

  // Entries held when a window start was marked far
  // Every hit that a window can claim is stored long before its start turns
  // far, and turns far itself later than the start. So when the table marks a
  // start far we note, per slot, the entries of that index that are stored
  // and not far, and a far window claims only those. Their times then lie
  // within 2^17 ticks of each other, so the modular compare stays exact
  // however long the slot waits. A new entry is no candidate of any mark.
  entry_vec_t far_candidate_q[NUM_SLOTS];

  entry_vec_t far_marked[NUM_SLOTS];
  entry_vec_t far_noted[NUM_SLOTS];

  // Whole vectors per slot, which keeps the simulation of 72 sources fast
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      far_marked[s] = (entry_epoch_q & {DEPTH{bcast_q.far_mark[s][1]}}) |
          (~entry_epoch_q & {DEPTH{bcast_q.far_mark[s][0]}});
      far_noted[s] = entry_valid_q & ~entry_far_q & far_marked[s];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      far_candidate_q[s] <= (far_candidate_q[s] & ~far_marked[s] | far_noted[s]) & ~write_place;
    end
  end

  // Parallel compare
  // An entry killed by the release in this cycle is already treated as dead,
  // so it is either copied or counted as expired, never both.
  entry_vec_t match_now;
  entry_vec_t far_candidate;

  assign far_candidate = far_candidate_q[bcast_q.slot];

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      match_now[i] = bcast_q.valid && entry_valid_q[i] && !entry_dead_q[i] && !release_kill[i] &&
          bcast_q.win[entry_epoch_q[i]].claim &&
          (bcast_q.win[entry_epoch_q[i]].far_past ? far_candidate[i] : !entry_far_q[i]) &&
          tsx_in_window(entry_time_q[i], bcast_q.win[entry_epoch_q[i]].start,
                        bcast_q.win[entry_epoch_q[i]].width);
    end
  end

  // Expiry scan
  // A far horizon kills nothing by time. Any other horizon kills a far entry
  // whatever its time says, because the modular compare no longer holds.
  logic scan_epoch;
  tsx_t scan_time;
  tsx_t scan_horizon;
  logic scan_before;
  logic scan_far;
  logic scan_kill;

  assign scan_epoch = entry_epoch_q[scan_q];
  assign scan_time = entry_time_q[scan_q];
  assign scan_horizon = horizon_q.time_x[scan_epoch];
  assign scan_before = tsx_before(scan_time, scan_horizon);
  assign scan_far = entry_valid_q[scan_q] && turned_far(now_q, scan_time);
  assign scan_kill    = entry_valid_q[scan_q] && !entry_dead_q[scan_q] &&
      horizon_q.valid[scan_epoch] && !horizon_q.far_past[scan_epoch] &&
      (entry_far_q[scan_q] || scan_before);

  // Entry state
  entry_vec_t scan_place;
  logic [CNT_W-1:0] free_count;

  always_comb begin
    free_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      free_count = free_count + CNT_W'(free_now[i]);
    end
  end

  entry_vec_t dead_next;

  assign scan_place = entry_vec_t'(1) << scan_q;
  assign dead_next  = entry_dead_q | (release_kill & entry_valid_q) | (scan_kill ? scan_place : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      entry_claimed_q <= '0;
      entry_dead_q    <= '0;
      entry_far_q     <= '0;
      entry_epoch_q   <= '0;
      scan_q          <= '0;
      count_q         <= '0;
    end else begin
      entry_valid_q   <= (entry_valid_q & ~free_now) | write_place;
      entry_claimed_q <= (entry_claimed_q | match_now) & ~free_now & ~write_place;
      entry_dead_q    <= dead_next & ~free_now & ~write_place;
      entry_far_q     <= (entry_far_q | (scan_far ? scan_place : '0)) & ~free_now & ~write_place;

      if (write_en) begin
        entry_dead_q[write_index]  <= release_q.valid && (release_q.idx == wr_epoch_i);
        entry_epoch_q[write_index] <= wr_epoch_i;
      end

      scan_q  <= next_index(scan_q);
      count_q <= count_q + CNT_W'(write_en) - free_count;
    end
  end

  // Payload, time and order are qualified by entry_valid_q
  always_ff @(posedge clk) begin
    if (write_en) begin
      entry_payload_q[write_index] <= wr_payload_i;
      entry_time_q[write_index]    <= wr_t_i;
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = i + 1; j < DEPTH; j++) begin
        if (write_place[j]) begin
          written_before_q[pair_index(i, j)] <= 1'b1;
        end else if (write_place[i]) begin
          written_before_q[pair_index(i, j)] <= 1'b0;
        end
      end
    end
  end

  // Drop records
  // Record r belongs to epoch index r / DROP_RECS_PER_EPOCH, so records of
  // two epochs never merge and a new-epoch drop always finds a place. Once
  // the earliest time of a record turns far, the record is open and reaches
  // back without limit, and once its latest time turns far it is far too.
  logic [NUM_RECORDS-1:0] record_valid_q;
  logic [NUM_RECORDS-1:0] record_open_q;
  logic [NUM_RECORDS-1:0] record_far_q;
  tsx_t record_min_q[NUM_RECORDS];
  tsx_t record_max_q[NUM_RECORDS];
  loss_t record_count_q[NUM_RECORDS];
  logic [1:0][REC_W-1:0] record_newest_q;

  logic [NUM_RECORDS-1:0] record_expire;
  logic [NUM_RECORDS-1:0] record_release;
  logic [NUM_RECORDS-1:0] record_drop;
  logic [NUM_RECORDS-1:0] record_min_far;
  logic [NUM_RECORDS-1:0] record_max_far;
  logic [NUM_RECORDS-1:0] drop_below_min;
  logic [NUM_RECORDS-1:0] drop_above_max;
  logic drop_open;
  logic [REC_W-1:0] drop_slot;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      record_expire[r] = record_valid_q[r] && horizon_q.valid[r/DROP_RECS_PER_EPOCH] &&
          !horizon_q.far_past[r/DROP_RECS_PER_EPOCH] && (record_far_q[r] ||
          tsx_before(record_max_q[r], horizon_q.time_x[r/DROP_RECS_PER_EPOCH]));
      record_release[r] = release_q.valid && (release_q.idx == 1'(r / DROP_RECS_PER_EPOCH));
      record_drop[r] = drop_en && (wr_epoch_i == 1'(r / DROP_RECS_PER_EPOCH)) &&
          (drop_slot == REC_W'(r % DROP_RECS_PER_EPOCH));
      record_min_far[r] = turned_far(now_q, record_min_q[r]);
      record_max_far[r] = turned_far(now_q, record_max_q[r]);
      drop_below_min[r] = !record_open_q[r] && tsx_before(wr_t_i, record_min_q[r]);
      drop_above_max[r] = record_far_q[r] || tsx_before(record_max_q[r], wr_t_i);
    end
  end

  // Open the lowest free record of the drop's epoch, else merge into its newest
  always_comb begin
    drop_open = 1'b0;
    drop_slot = record_newest_q[wr_epoch_i];
    for (int k = DROP_RECS_PER_EPOCH - 1; k >= 0; k--) begin
      if (!record_valid_q[32'(wr_epoch_i)*DROP_RECS_PER_EPOCH+k]) begin
        drop_open = 1'b1;
        drop_slot = REC_W'(k);
      end
    end
  end

  // A drop merged into a far record becomes its latest time, and the record
  // stays open, so it still counts toward every window of the older drops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q  <= '0;
      record_open_q   <= '0;
      record_far_q    <= '0;
      record_newest_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RECORDS; r++) begin
        if (record_release[r]) begin
          record_valid_q[r] <= 1'b0;
        end else if (record_drop[r]) begin
          record_valid_q[r] <= 1'b1;
        end else if (record_expire[r]) begin
          record_valid_q[r] <= 1'b0;
        end

        if (record_drop[r] && drop_open) begin
          record_open_q[r] <= 1'b0;
          record_far_q[r]  <= 1'b0;
        end else if (record_drop[r]) begin
          record_open_q[r] <= record_open_q[r] || record_min_far[r] || record_max_far[r];
          record_far_q[r]  <= 1'b0;
        end else if (record_valid_q[r]) begin
          record_open_q[r] <= record_open_q[r] || record_min_far[r] || record_max_far[r];
          record_far_q[r]  <= record_far_q[r] || record_max_far[r];
        end
      end
      if (drop_en && drop_open) begin
        record_newest_q[wr_epoch_i] <= drop_slot;
      end
    end
  end

  // Record range and count are qualified by record_valid_q
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (record_drop[r]) begin
        if (drop_open) begin
          record_min_q[r]   <= wr_t_i;
          record_max_q[r]   <= wr_t_i;
          record_count_q[r] <= LOSS_CNT_W'(1);
        end else begin
          if (drop_below_min[r]) begin
            record_min_q[r] <= wr_t_i;
          end
          if (drop_above_max[r]) begin
            record_max_q[r] <= wr_t_i;
          end
          if (record_count_q[r] != '1) begin
            record_count_q[r] <= record_count_q[r] + 1'b1;
          end
        end
      end
    end
  end

  // Stage 2 matches and record distances
  logic st2_valid_q;
  logic [SLOT_W-1:0] st2_slot_q;
  base_pair_t st2_base_q;
  entry_vec_t st2_match_q;
  logic [1:0][WIN_W-1:0] st2_width_q;
  logic [1:0] st2_win_far_q;
  logic [NUM_RECORDS-1:0] st2_live_q;
  logic [NUM_RECORDS-1:0] st2_open_q;
  logic [NUM_RECORDS-1:0] st2_far_q;
  logic [NUM_RECORDS-1:0] st2_reaches_q;
  tsx_t st2_lead_q[NUM_RECORDS];
  tsx_t st2_lag_q[NUM_RECORDS];
  tsx_t st2_span_q[NUM_RECORDS];
  loss_t st2_count_q[NUM_RECORDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st2_valid_q   <= 1'b0;
      st2_slot_q    <= '0;
      st2_base_q    <= '0;
      st2_match_q   <= '0;
      st2_width_q   <= '0;
      st2_win_far_q <= '0;
      st2_live_q    <= '0;
      st2_open_q    <= '0;
      st2_far_q     <= '0;
    end else begin
      st2_valid_q <= bcast_q.valid;
      st2_slot_q  <= bcast_q.slot;
      st2_match_q <= match_now;
      for (int e = 0; e < 2; e++) begin
        st2_base_q[e]    <= bcast_q.win[e].base;
        st2_width_q[e]   <= bcast_q.win[e].width;
        st2_win_far_q[e] <= bcast_q.win[e].far_past;
      end
      for (int r = 0; r < NUM_RECORDS; r++) begin
        st2_live_q[r] <= bcast_q.valid && record_valid_q[r] &&
            bcast_q.win[r/DROP_RECS_PER_EPOCH].claim;
        st2_open_q[r] <= record_open_q[r];
        st2_far_q[r] <= record_far_q[r];
      end
    end
  end

  // Two arcs overlap when either one holds the other's first tick. An open
  // record overlaps every window that starts at or before its latest time.
  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      st2_lead_q[r]  <= bcast_q.win[r/DROP_RECS_PER_EPOCH].start - record_min_q[r];
      st2_lag_q[r]   <= record_min_q[r] - bcast_q.win[r/DROP_RECS_PER_EPOCH].start;
      st2_span_q[r]  <= record_max_q[r] - record_min_q[r];
      st2_count_q[r] <= record_count_q[r];
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      st2_reaches_q[r] <= !tsx_before(record_max_q[r], bcast_q.win[r/DROP_RECS_PER_EPOCH].start);
    end
  end

  // Stage 3 record overlap
  // A far record meets only far windows, and an open one meets every far
  // window, which can only add to the loss.
  logic st3_valid_q;
  logic [SLOT_W-1:0] st3_slot_q;
  base_pair_t st3_base_q;
  entry_vec_t st3_match_q;
  logic st3_any_q;
  loss_t st3_loss_q[NUM_RECORDS];
  logic [NUM_RECORDS-1:0] overlap;

  always_comb begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (st2_open_q[r]) begin
        overlap[r] = st2_live_q[r] && (st2_win_far_q[r/DROP_RECS_PER_EPOCH] ||
            (!st2_far_q[r] && st2_reaches_q[r]));
      end else begin
        overlap[r] = st2_live_q[r] && ((st2_lead_q[r] <= st2_span_q[r]) ||
            (st2_lag_q[r] <= TSX_W'(st2_width_q[r/DROP_RECS_PER_EPOCH])));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st3_valid_q <= 1'b0;
      st3_slot_q  <= '0;
      st3_base_q  <= '0;
      st3_match_q <= '0;
      st3_any_q   <= 1'b0;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        st3_loss_q[r] <= '0;
      end
    end else begin
      st3_valid_q <= st2_valid_q;
      st3_slot_q  <= st2_slot_q;
      st3_base_q  <= st2_base_q;
      st3_match_q <= st2_match_q;
      st3_any_q   <= |st2_match_q;
      for (int r = 0; r < NUM_RECORDS; r++) begin
        st3_loss_q[r] <= overlap[r] ? st2_count_q[r] : '0;
      end
    end
  end

  // Stage 4 loss and ne
  logic st4_valid_q;
  logic [SLOT_W-1:0] st4_slot_q;
  base_pair_t st4_base_q;
  entry_vec_t st4_match_q;
  logic st4_ne_q;
  loss_t [1:0] st4_loss_q;
  loss_t [1:0] epoch_loss;
  logic loss_seen;

  always_comb begin
    loss_seen = 1'b0;
    for (int e = 0; e < 2; e++) begin
      epoch_loss[e] = '0;
      for (int k = 0; k < DROP_RECS_PER_EPOCH; k++) begin
        epoch_loss[e] = loss_add(epoch_loss[e], st3_loss_q[e*DROP_RECS_PER_EPOCH+k]);
        loss_seen = loss_seen || (st3_loss_q[e*DROP_RECS_PER_EPOCH+k] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st4_valid_q <= 1'b0;
      st4_slot_q  <= '0;
      st4_base_q  <= '0;
      st4_match_q <= '0;
      st4_ne_q    <= 1'b0;
      st4_loss_q  <= '0;
    end else begin
      st4_valid_q <= st3_valid_q;
      st4_slot_q  <= st3_slot_q;
      st4_base_q  <= st3_base_q;
      st4_match_q <= st3_match_q;
      st4_ne_q    <= st3_valid_q && (st3_any_q || loss_seen);
      st4_loss_q  <= epoch_loss;
    end
  end

  assign ne_o = st4_valid_q && st4_ne_q;

  // Match queue
  // Kept in open registers instead of mel_fifo because the head release must
  // see the match bits of every queued vector. A vector is popped only after
  // its bits have all been cleared by the copier, so empty places hold zeros.
  entry_vec_t queue_match_q[MATCH_Q_DEPTH];
  logic [SLOT_W-1:0] queue_slot_q[MATCH_Q_DEPTH];
  loss_t queue_loss_q[MATCH_Q_DEPTH];
  base_pair_t queue_base_q[MATCH_Q_DEPTH];
  logic [MATCH_Q_DEPTH-1:0] queue_ne_q;
  logic [QPTR_W-1:0] queue_rd_q;
  logic [QPTR_W-1:0] queue_wr_q;
  logic [QCNT_W-1:0] queue_count_q;

  logic queue_push;
  logic queue_pop;
  loss_t push_loss;

  assign queue_push = st4_valid_q;
  assign push_loss  = loss_add(st4_loss_q[0], st4_loss_q[1]);

  // Copier select
  // The oldest remaining match goes first: an entry is picked when no other
  // remaining entry was written before it.
  entry_vec_t remaining;
  entry_vec_t copy_pick;
  logic remaining_any;
  logic copy_found;
  logic [IDX_W-1:0] copy_index;
  logic queue_nonempty;
  logic stage_b_open;
  logic issue_copy;
  logic issue_marker;

  logic b_valid_q;
  logic b_marker_q;
  logic [IDX_W-1:0] b_index_q;
  logic [SLOT_W-1:0] b_slot_q;
  loss_t b_loss_q;
  base_pair_t b_base_q;
  logic b_advance;

  assign queue_nonempty = (queue_count_q != '0);
  assign remaining = queue_nonempty ? queue_match_q[queue_rd_q] : '0;
  assign remaining_any = |remaining;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      copy_pick[i] = remaining[i] && ((remaining & older_than[i]) == '0);
    end
  end

  mel_prio_enc #(
      .WIDTH(DEPTH)
  ) u_copy_enc (
      .req_i(copy_pick),
      .any_o(copy_found),
      .idx_o(copy_index)
  );

  assign b_advance = b_valid_q && (!cp_valid_o || cp_ready_i);
  assign stage_b_open = !b_valid_q || b_advance;
  assign issue_copy = remaining_any && stage_b_open;
  assign issue_marker = queue_nonempty && !remaining_any && queue_ne_q[queue_rd_q] && stage_b_open;
  assign queue_pop = queue_nonempty && !remaining_any && (!queue_ne_q[queue_rd_q] || stage_b_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < MATCH_Q_DEPTH; q++) begin
        queue_match_q[q] <= '0;
      end
      queue_ne_q    <= '0;
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
    end else begin
      if (issue_copy) begin
        queue_match_q[queue_rd_q] <= remaining & ~copy_pick;
      end
      if (queue_push) begin
        queue_match_q[queue_wr_q] <= st4_match_q;
        queue_ne_q[queue_wr_q]    <= st4_ne_q;
        queue_wr_q                <= next_queue_ptr(queue_wr_q);
      end
      if (queue_pop) begin
        queue_rd_q <= next_queue_ptr(queue_rd_q);
      end
      queue_count_q <= queue_count_q + QCNT_W'(queue_push) - QCNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_slot_q[queue_wr_q] <= st4_slot_q;
      queue_loss_q[queue_wr_q] <= push_loss;
      queue_base_q[queue_wr_q] <= st4_base_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_o <= 1'b0;
    end else begin
      credit_o <= queue_pop;
    end
  end

  // Copier stage B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q  <= 1'b0;
      b_marker_q <= 1'b0;
      b_index_q  <= '0;
      b_slot_q   <= '0;
      b_loss_q   <= '0;
      b_base_q   <= '0;
    end else if (issue_copy || issue_marker) begin
      b_valid_q  <= 1'b1;
      b_marker_q <= issue_marker;
      b_index_q  <= copy_index;
      b_slot_q   <= queue_slot_q[queue_rd_q];
      b_loss_q   <= queue_loss_q[queue_rd_q];
      b_base_q   <= queue_base_q[queue_rd_q];
    end else if (b_advance) begin
      b_valid_q <= 1'b0;
    end
  end

  // Copier output register
  logic b_epoch;

  assign b_epoch = entry_epoch_q[b_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_o   <= 1'b0;
      cp_marker_o  <= 1'b0;
      cp_slot_o    <= '0;
      cp_payload_o <= '0;
      cp_t_o       <= '0;
      cp_epoch_o   <= 1'b0;
      cp_loss_o    <= '0;
    end else if (b_advance) begin
      cp_valid_o  <= 1'b1;
      cp_marker_o <= b_marker_q;
      cp_slot_o   <= b_slot_q;
      if (b_marker_q) begin
        cp_payload_o <= '0;
        cp_t_o       <= '0;
        cp_epoch_o   <= 1'b0;
        cp_loss_o    <= b_loss_q;
      end else begin
        cp_payload_o <= entry_payload_q[b_index_q];
        cp_t_o       <= entry_time_q[b_index_q][TS_W-1:0] - b_base_q[b_epoch];
        cp_epoch_o   <= b_epoch;
        cp_loss_o    <= '0;
      end
    end else if (cp_ready_i) begin
      cp_valid_o <= 1'b0;
    end
  end

  // Held entries
  // Stage B still reads its entry in the next cycle, so it holds the entry
  // like a queued vector does.
  entry_vec_t b_hold;

  assign b_hold = (b_valid_q && !b_marker_q) ? entry_vec_t'(1) << b_index_q : '0;

  always_comb begin
    held = st2_match_q | st3_match_q | st4_match_q | b_hold;
    for (int q = 0; q < MATCH_Q_DEPTH; q++) begin
      held = held | queue_match_q[q];
    end
  end

  // Release expiry count
  // A release can kill every entry at once while expired_o carries one event
  // per cycle. We count the unclaimed victims in two registered steps (per
  // group of eight, then the sum) into a backlog. The scan victim of the
  // release cycle is left out because the scan reports it, and a hit written
  // dead in that cycle is counted here.
  localparam int unsigned GROUP = 8;
  localparam int unsigned NUM_GROUPS = (DEPTH + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP + 1);
  localparam int unsigned BACKLOG_W = CNT_W + 1;

  typedef logic [NUM_GROUPS*GROUP-1:0] group_vec_t;

  entry_vec_t release_unclaimed;
  group_vec_t release_grouped;
  logic release_write_dead;
  logic [NUM_GROUPS-1:0][GROUP_CNT_W-1:0] group_count;
  logic [NUM_GROUPS-1:0][GROUP_CNT_W-1:0] group_count_q;
  logic release_write_q;
  logic [CNT_W-1:0] release_total;
  logic [CNT_W-1:0] release_count_q;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      release_unclaimed[i] = release_kill[i] && entry_valid_q[i] && !entry_dead_q[i] &&
          !entry_claimed_q[i] && !(scan_kill && (IDX_W'(i) == scan_q));
    end
  end

  assign release_grouped = group_vec_t'(release_unclaimed);
  assign release_write_dead = write_en && release_q.valid && (release_q.idx == wr_epoch_i);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_count[g] = '0;
      for (int k = 0; k < GROUP; k++) begin
        group_count[g] = group_count[g] + GROUP_CNT_W'(release_grouped[g*GROUP+k]);
      end
    end
  end

  always_comb begin
    release_total = CNT_W'(release_write_q);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      release_total = release_total + CNT_W'(group_count_q[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q   <= '0;
      release_write_q <= 1'b0;
      release_count_q <= '0;
    end else begin
      group_count_q   <= group_count;
      release_write_q <= release_write_dead;
      release_count_q <= release_total;
    end
  end

  // Monitor events
  // The backlog reports in cycles in which the scan has nothing to report.
  logic overflow_q;
  logic expired_q;
  logic scan_expire;
  logic backlog_report;
  logic [BACKLOG_W-1:0] backlog_q;
  logic [BACKLOG_W:0] backlog_sum;

  assign scan_expire = scan_kill && !entry_claimed_q[scan_q] && !match_now[scan_q];
  assign backlog_report = !scan_expire && (backlog_q != '0);
  assign backlog_sum = {1'b0, backlog_q} + (BACKLOG_W + 1)'(release_count_q) -
      (BACKLOG_W + 1)'(backlog_report);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
      expired_q  <= 1'b0;
      backlog_q  <= '0;
    end else begin
      overflow_q <= drop_en;
      expired_q  <= scan_expire || backlog_report;
      backlog_q  <= backlog_sum[BACKLOG_W-1:0];
    end
  end

  assign wr_stored_o = write_en;
  assign overflow_o  = overflow_q;
  assign expired_o   = expired_q;
  assign full_o      = full;
  assign used_o      = count_q;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "mel_match_buffer depth must be a power of two");
  end

  a_match_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && !queue_pop |-> queue_count_q < QCNT_W'(MATCH_Q_DEPTH));

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CNT_W'(DEPTH));

  // Places and the count
  entry_vec_t valid_expected_q;
  entry_vec_t written_q;
  logic [CNT_W-1:0] valid_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_expected_q <= '0;
      written_q        <= '0;
    end else begin
      valid_expected_q <= (entry_valid_q & ~free_now) | write_place;
      written_q        <= write_place;
    end
  end

  assign valid_total = CNT_W'($countones(entry_valid_q));

  a_count_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == valid_total);

  a_valid_follows_writes :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid_q == valid_expected_q);

  a_full_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    full |-> (entry_valid_q & (~entry_dead_q | held)) == '1);

  a_write_place_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_en |-> !entry_valid_q[write_index] || free_now[write_index]);

  a_free_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) (free_now & held) == '0);

  a_held_entries_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) (held & ~entry_valid_q) == '0);

  a_held_entries_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) (held & ~entry_claimed_q) == '0);

  // Age order
  for (genvar i = 0; i < DEPTH; i++) begin : g_order_check
    localparam entry_vec_t SELF = entry_vec_t'(1) << i;

    a_new_entry_youngest :
    assert property (@(posedge clk) disable iff (!rst_n)
      written_q[i] |-> (older_than[i] & entry_valid_q) == (entry_valid_q & ~SELF));

    a_far_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_far_q[i] && !free_now[i] && !write_place[i] |=> entry_far_q[i]);

    a_far_no_match :
    assert property (@(posedge clk) disable iff (!rst_n)
      match_now[i] && entry_far_q[i] |-> bcast_q.win[entry_epoch_q[i]].far_past);

    a_far_match_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
      match_now[i] && bcast_q.win[entry_epoch_q[i]].far_past |-> far_candidate[i]);
  end

  // Copier
  a_copy_from_remaining :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_copy |-> copy_found && remaining[copy_index] && entry_valid_q[copy_index]);

  a_copy_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_copy |-> (remaining & older_than[copy_index]) == '0);

  a_copy_left_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid_q && !b_marker_q |-> !remaining[b_index_q]);

  a_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> remaining == '0);

  a_copy_stall_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cp_valid_o && !cp_ready_i |=> cp_valid_o && $stable(
      {cp_marker_o, cp_slot_o, cp_payload_o, cp_t_o, cp_epoch_o, cp_loss_o}
  ));

  a_backlog_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !backlog_sum[BACKLOG_W]);

  a_release_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) release_total <= CNT_W'(DEPTH));

  a_ne_latency :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_i.valid |-> ##NE_LATENCY st4_valid_q);

  // No window may start before the horizon of its epoch while we compare,
  // otherwise the scan can kill an entry that this broadcast must claim. A
  // far horizon makes no claim about its time.
  for (genvar e = 0; e < 2; e++) begin : g_horizon_check
    logic start_before_horizon;

    assign start_before_horizon = tsx_before(bcast_q.win[e].start, horizon_q.time_x[e]);

    a_horizon_behind_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      bcast_q.valid && bcast_q.win[e].claim && horizon_q.valid[e] && !horizon_q.far_past[e] |->
        !start_before_horizon);
  end

  // Drop records
  for (genvar r = 0; r < NUM_RECORDS; r++) begin : g_record_check
    a_far_record_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      record_valid_q[r] && record_far_q[r] |-> record_open_q[r]);

    a_far_record_only_far_windows :
    assert property (@(posedge clk) disable iff (!rst_n)
      overlap[r] && st2_far_q[r] |-> st2_win_far_q[r/DROP_RECS_PER_EPOCH]);
  end
`endif

endmodule
