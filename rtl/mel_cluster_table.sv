// Open strip clusters of one strip group
//
// Each cycle one strip is compared with every open cluster of the same T and
// epoch index, and it extends, joins, repeats into or opens a cluster in that
// cycle, so the next strip sees the updated table. A cluster is due on its
// close tick. The due set of each tick is queued as one batch, and batches
// drain oldest first, one cluster per cycle in ascending first-strip order.
module mel_cluster_table
  import mel_pkg::*;
#(
    parameter int unsigned SIZE = CLUSTER_TABLE_SIZE,
    localparam int unsigned COUNT_W = $clog2(SIZE + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  tsx_t                       now_i,
    input  release_t                   release_i,
    input  logic                       in_valid_i,
    input  logic     [STRIP_IDX_W-1:0] in_strip_i,
    input  tsx_t                       in_t_i,
    input  logic                       in_epoch_i,
    input  logic     [      TOT_W-1:0] in_tot_i,
    input  tsx_t                       in_close_i,
    output logic                       drop_o,
    output logic     [    COUNT_W-1:0] released_o,
    output logic                       out_valid_o,
    output logic     [STRIP_IDX_W-1:0] out_first_o,
    output logic     [STRIP_IDX_W-1:0] out_last_o,
    output tsx_t                       out_t_o,
    output logic                       out_epoch_o,
    output logic     [      TOT_W-1:0] out_tot_o
);

  localparam int unsigned IDX_W = (SIZE > 1) ? $clog2(SIZE) : 1;

  typedef struct packed {
    logic [STRIP_IDX_W-1:0] first;
    logic [STRIP_IDX_W-1:0] last;
    tsx_t                   t;
    logic                   epoch;
    logic [TOT_W-1:0]       tot;
    tsx_t                   close;
  } cluster_t;

  logic     [     SIZE-1:0] valid_q;
  logic     [     SIZE-1:0] queued_q;
  cluster_t [     SIZE-1:0] entry_q;

  // Neighbours of the incoming strip
  logic     [STRIP_IDX_W:0] strip_below;
  logic     [STRIP_IDX_W:0] strip_above;
  logic     [     SIZE-1:0] same_t;
  logic     [     SIZE-1:0] covering;
  logic     [     SIZE-1:0] left;
  logic     [     SIZE-1:0] right;

  // Six-bit neighbours keep strip 0 and strip 31 from wrapping onto the
  // opposite edge of the group.
  assign strip_below = {1'b0, in_strip_i} - 1'b1;
  assign strip_above = {1'b0, in_strip_i} + 1'b1;

  always_comb begin
    for (int i = 0; i < SIZE; i++) begin
      same_t[i] = in_valid_i && valid_q[i] &&
          (entry_q[i].t == in_t_i) && (entry_q[i].epoch == in_epoch_i);
      covering[i] = same_t[i] &&
          (entry_q[i].first <= in_strip_i) && (in_strip_i <= entry_q[i].last);
      left[i] = same_t[i] && ({1'b0, entry_q[i].last} == strip_below);
      right[i] = same_t[i] && ({1'b0, entry_q[i].first} == strip_above);
    end
  end

  // Cluster on the right, for a join
  logic                   any_covering;
  logic                   any_left;
  logic                   any_right;
  logic [STRIP_IDX_W-1:0] right_last;
  logic [      TOT_W-1:0] right_tot;
  logic [      TOT_W-1:0] merged_tot;

  always_comb begin
    right_last = '0;
    right_tot  = '0;
    for (int i = 0; i < SIZE; i++) begin
      if (right[i]) begin
        right_last = right_last | entry_q[i].last;
        right_tot  = right_tot | entry_q[i].tot;
      end
    end
  end

  assign any_covering = |covering;
  assign any_left = |left;
  assign any_right = |right;
  assign merged_tot = (any_right && (right_tot > in_tot_i)) ? right_tot : in_tot_i;

  // Free entry for a new cluster
  logic             open;
  logic             any_free;
  logic [IDX_W-1:0] free_idx;

  mel_prio_enc #(
      .WIDTH(SIZE)
  ) u_free_enc (
      .req_i(~valid_q),
      .any_o(any_free),
      .idx_o(free_idx)
  );

  assign open   = in_valid_i && !any_covering && !any_left && !any_right;
  assign drop_o = open && !any_free;

  // Due clusters, one batch per tick
  logic [   SIZE-1:0] due_now;
  logic               batch_push_ready;
  logic               batch_valid;
  logic [   SIZE-1:0] batch_head;
  logic               batch_pop;
  logic [COUNT_W-1:0] batch_count;

  always_comb begin
    for (int i = 0; i < SIZE; i++) begin
      due_now[i] = valid_q[i] && !queued_q[i] && (entry_q[i].close == now_i);
    end
  end

  mel_fifo #(
      .T    (logic [SIZE-1:0]),
      .DEPTH(SIZE)
  ) u_batch_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(|due_now),
      .wr_ready_o(batch_push_ready),
      .wr_data_i (due_now),
      .rd_valid_o(batch_valid),
      .rd_ready_i(batch_pop),
      .rd_data_o (batch_head),
      .count_o   (batch_count)
  );

  // Lowest first strip of the head batch
  logic     [SIZE-1:0] avail;
  logic     [SIZE-1:0] pick;
  logic                any_pick;
  cluster_t            picked;

  assign avail = batch_valid ? (batch_head & queued_q & valid_q) : '0;

  always_comb begin
    for (int i = 0; i < SIZE; i++) begin
      pick[i] = avail[i];
      for (int j = 0; j < SIZE; j++) begin
        if ((j != i) && avail[j]) begin
          if ((entry_q[j].first < entry_q[i].first) ||
              ((entry_q[j].first == entry_q[i].first) && (j < i))) begin
            pick[i] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    picked = '0;
    for (int i = 0; i < SIZE; i++) begin
      if (pick[i]) begin
        picked = picked | entry_q[i];
      end
    end
  end

  assign any_pick  = |pick;
  assign batch_pop = batch_valid && ((avail & ~pick) == '0);

  // Open clusters of the released epoch
  logic [SIZE-1:0] release_kill;

  always_comb begin
    for (int i = 0; i < SIZE; i++) begin
      release_kill[i] = release_i.valid && valid_q[i] && (release_i.idx == entry_q[i].epoch);
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      queued_q <= '0;
    end else begin
      for (int i = 0; i < SIZE; i++) begin
        if (open && any_free && (free_idx == IDX_W'(i))) begin
          valid_q[i] <= 1'b1;
        end
        if (right[i] && any_left) begin
          valid_q[i] <= 1'b0;
        end
        if (due_now[i]) begin
          queued_q[i] <= 1'b1;
        end
        if (pick[i]) begin
          valid_q[i]  <= 1'b0;
          queued_q[i] <= 1'b0;
        end
        // Only a cluster already open can belong to the released epoch. A
        // free entry still holds the epoch of its last cluster, and a strip
        // of the live epoch may be opening a cluster there in this cycle.
        if (release_kill[i]) begin
          valid_q[i]  <= 1'b0;
          queued_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SIZE; i++) begin
      if (open && any_free && (free_idx == IDX_W'(i))) begin
        entry_q[i].first <= in_strip_i;
        entry_q[i].last  <= in_strip_i;
        entry_q[i].t     <= in_t_i;
        entry_q[i].epoch <= in_epoch_i;
        entry_q[i].tot   <= in_tot_i;
        entry_q[i].close <= in_close_i;
      end
      if ((covering[i] || left[i] || right[i]) && (merged_tot > entry_q[i].tot)) begin
        entry_q[i].tot <= merged_tot;
      end
      if (left[i]) begin
        entry_q[i].last <= any_right ? right_last : in_strip_i;
      end
      if (right[i] && !any_left) begin
        entry_q[i].first <= in_strip_i;
      end
    end
  end

  // Drain register
  logic                   out_valid_q;
  logic [STRIP_IDX_W-1:0] out_first_q;
  logic [STRIP_IDX_W-1:0] out_last_q;
  tsx_t                   out_t_q;
  logic                   out_epoch_q;
  logic [      TOT_W-1:0] out_tot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= any_pick && !(release_i.valid && (release_i.idx == picked.epoch));
    end
  end

  always_ff @(posedge clk) begin
    if (any_pick) begin
      out_first_q <= picked.first;
      out_last_q  <= picked.last;
      out_t_q     <= picked.t;
      out_epoch_q <= picked.epoch;
      out_tot_q   <= picked.tot;
    end
  end

  // Release count
  // Every cluster that the release takes from the table is reported once,
  // the one picked in the release cycle included.
  logic [COUNT_W-1:0] released;
  logic [COUNT_W-1:0] released_q;

  always_comb begin
    released = '0;
    for (int i = 0; i < SIZE; i++) begin
      released = released + COUNT_W'(release_kill[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '0;
    end else begin
      released_q <= released;
    end
  end

  assign released_o  = released_q;
  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_last_o  = out_last_q;
  assign out_t_o     = out_t_q;
  assign out_epoch_o = out_epoch_q;
  assign out_tot_o   = out_tot_q;

`ifndef SYNTHESIS
  // Open clusters of one tick never touch or overlap
  logic            table_clash;
  logic [SIZE-1:0] close_passed;
  logic            close_ahead;

  always_comb begin
    table_clash = 1'b0;
    for (int i = 0; i < SIZE; i++) begin
      for (int j = i + 1; j < SIZE; j++) begin
        if (valid_q[i] && valid_q[j] && (entry_q[i].t == entry_q[j].t) &&
            (entry_q[i].epoch == entry_q[j].epoch) &&
            ({1'b0, entry_q[j].first} <= {1'b0, entry_q[i].last} + 1'b1) &&
            ({1'b0, entry_q[i].first} <= {1'b0, entry_q[j].last} + 1'b1)) begin
          table_clash = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SIZE; i++) begin
      close_passed[i] = tsx_before(entry_q[i].close, now_i);
    end
  end

  assign close_ahead = tsx_before(now_i, in_close_i);

  a_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !table_clash);

  for (genvar i = 0; i < SIZE; i++) begin : g_entry_checks
    a_first_le_last :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] |-> entry_q[i].first <= entry_q[i].last);

    // A cluster whose close tick passed without being queued would never leave
    a_close_not_missed :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] && !queued_q[i] |-> !close_passed[i]);

    a_queued_is_valid :
    assert property (@(posedge clk) disable iff (!rst_n) queued_q[i] |-> valid_q[i]);

    // Strips of a due cluster would be late, so a queued entry is frozen
    a_queued_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) same_t[i] |-> !queued_q[i]);
  end

  // At most one cluster holds or borders the strip on each side
  a_one_covering :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(covering));

  a_one_left :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(left));

  a_one_right :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(right));

  a_covering_alone :
  assert property (@(posedge clk) disable iff (!rst_n) any_covering |-> !(any_left || any_right));

  a_open_in_future :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i |-> close_ahead);

  a_batch_room :
  assert property (@(posedge clk) disable iff (!rst_n) (|due_now) |-> batch_push_ready);

  a_batch_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
    (batch_count != '0) |-> batch_valid && (batch_head != '0));

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));

  // Clusters of one batch leave in ascending first-strip order
  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    any_pick && !batch_pop && !release_i.valid |=> any_pick && (picked.first >= out_first_q));
`endif

endmodule
