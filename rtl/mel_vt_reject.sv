// Reject lookup of the validation table
//
// We keep one record per VALIDATE tag that says whether the tag's latest
// VALIDATE sits unstarted in a slot (placed), has been started by the builder,
// or holds no slot at all. A REJECT pulse is registered, its tag is compared
// with every VALIDATE slot at once, and the youngest match, searched down from
// the tail, is registered with the tag's record for the slot ring to apply.
module mel_vt_reject
  import mel_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned NUM_SLOTS = mel_pkg::NUM_SLOTS,  // hides the package count
    parameter int unsigned SLOT_W    = $clog2(NUM_SLOTS)
    // verilator lint_on VARHIDDEN
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  cmd_rej_t                            rej_i,
    input  logic     [     SLOT_W:0]            head_i,
    input  logic     [     SLOT_W:0]            tail_i,
    input  logic     [NUM_SLOTS-1:0]            holder_i,
    input  logic     [NUM_SLOTS-1:0][TAG_W-1:0] tag_i,
    input  logic     [NUM_SLOTS-1:0]            started_i,
    input  logic                                slot_start_i,
    input  logic                                val_valid_i,
    input  logic                                val_placed_i,
    input  logic     [    TAG_W-1:0]            val_tag_i,
    input  logic                                lost_valid_i,
    input  logic     [    TAG_W-1:0]            lost_first_i,
    input  logic     [    TAG_W-1:0]            lost_count_i,
    output logic                                reject_valid_o,
    output logic                                reject_unmatched_o,
    output logic                                reject_placed_o,
    output logic     [   SLOT_W-1:0]            reject_slot_o
);

  localparam int unsigned NUM_TAGS = 2 ** TAG_W;

  typedef enum logic [1:0] {
    TAG_NONE,
    TAG_PLACED,
    TAG_STARTED
  } tag_state_e;

  typedef struct packed {
    logic             valid;
    logic             placed;
    logic [TAG_W-1:0] tag;
  } val_update_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] first;
    logic [TAG_W-1:0] count;
  } lost_update_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } start_update_t;

  typedef struct packed {
    logic              valid;
    tag_state_e        state;
    logic              hit;
    logic [SLOT_W-1:0] slot;
  } result_t;

  logic [SLOT_W-1:0] head_idx;
  logic [SLOT_W-1:0] tail_idx;

  assign head_idx = head_i[SLOT_W-1:0];
  assign tail_idx = tail_i[SLOT_W-1:0];

  // Start of a tag's youngest holder
  // An older slot can share the tag with a younger one after a long run of
  // refusals. Only the start of the youngest holder counts, since a REJECT
  // always means the VALIDATE that the host sent last.
  logic [    TAG_W-1:0] head_tag;
  logic [NUM_SLOTS-1:0] younger_twin;
  logic                 start_youngest;

  assign head_tag = tag_i[head_idx];

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_twin
    assign younger_twin[i] = holder_i[i] && (tag_i[i] == head_tag) && (head_idx != SLOT_W'(i));
  end

  assign start_youngest = slot_start_i && holder_i[head_idx] && (younger_twin == '0);

  // Record updates, one cycle behind the decisions
  val_update_t   val_q;
  lost_update_t  lost_q;
  start_update_t start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      val_q   <= '0;
      lost_q  <= '0;
      start_q <= '0;
    end else begin
      val_q.valid   <= val_valid_i;
      val_q.placed  <= val_placed_i;
      val_q.tag     <= val_tag_i;
      lost_q.valid  <= lost_valid_i;
      lost_q.first  <= lost_first_i;
      lost_q.count  <= lost_count_i;
      start_q.valid <= start_youngest;
      start_q.tag   <= head_tag;
    end
  end

  // Tag records
  // A start only moves a placed tag on, so a tag whose latest VALIDATE was
  // refused or lost stays unmatched when an older holder starts. A refusal or
  // loss in the same cycle as a start belongs to that later VALIDATE, so it is
  // written last and wins.
  tag_state_e [NUM_TAGS-1:0] record_q;
  logic       [NUM_TAGS-1:0] lost_tag;

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_lost_tag
    logic [TAG_W-1:0] offset;

    assign offset      = TAG_W'(t) - lost_q.first;
    assign lost_tag[t] = lost_q.valid && (offset < lost_q.count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= {NUM_TAGS{TAG_NONE}};
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (start_q.valid && (start_q.tag == TAG_W'(t)) && (record_q[t] == TAG_PLACED)) begin
          record_q[t] <= TAG_STARTED;
        end
        if (lost_tag[t]) begin
          record_q[t] <= TAG_NONE;
        end
        if (val_q.valid && (val_q.tag == TAG_W'(t))) begin
          record_q[t] <= val_q.placed ? TAG_PLACED : TAG_NONE;
        end
      end
    end
  end

  // Lookup
  cmd_rej_t                 rej_q;
  logic     [NUM_SLOTS-1:0] hit;
  logic     [NUM_SLOTS-1:0] below_tail;
  logic     [NUM_SLOTS-1:0] hit_reversed;
  logic     [NUM_SLOTS-1:0] below_tail_reversed;
  logic                     hit_any;
  logic                     below_tail_any;
  logic     [   SLOT_W-1:0] hit_from_top;
  logic     [   SLOT_W-1:0] below_tail_from_top;
  logic     [   SLOT_W-1:0] youngest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_q <= '0;
    end else begin
      rej_q <= rej_i;
    end
  end

  assign below_tail = (NUM_SLOTS'(1) << tail_idx) - NUM_SLOTS'(1);

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_hit
    assign hit[i] = holder_i[i] && (tag_i[i] == rej_q.tag);
    assign hit_reversed[NUM_SLOTS-1-i] = hit[i];
    assign below_tail_reversed[NUM_SLOTS-1-i] = hit[i] && below_tail[i];
  end

  // Youngest match
  // Slots below the tail index are younger than those at or above it, so the
  // highest hit below the tail wins, and otherwise the highest hit overall.
  mel_prio_enc #(
      .WIDTH(NUM_SLOTS)
  ) u_hit_enc (
      .req_i(hit_reversed),
      .any_o(hit_any),
      .idx_o(hit_from_top)
  );

  mel_prio_enc #(
      .WIDTH(NUM_SLOTS)
  ) u_below_tail_enc (
      .req_i(below_tail_reversed),
      .any_o(below_tail_any),
      .idx_o(below_tail_from_top)
  );

  assign youngest = SLOT_W'(NUM_SLOTS - 1) - (below_tail_any ? below_tail_from_top : hit_from_top);

  // Registered result
  result_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else begin
      result_q.valid <= rej_q.valid;
      result_q.state <= record_q[rej_q.tag];
      result_q.hit   <= hit_any;
      result_q.slot  <= youngest;
    end
  end

  assign reject_valid_o     = result_q.valid;
  assign reject_unmatched_o = (result_q.state == TAG_NONE);
  assign reject_placed_o    = (result_q.state == TAG_PLACED) && result_q.hit;
  assign reject_slot_o      = result_q.slot;

`ifndef SYNTHESIS
  // Holders of every tag, walked down from the tail
  logic [SLOT_W:0] count;
  logic [NUM_TAGS-1:0] youngest_found;
  logic [NUM_TAGS-1:0] youngest_started;
  logic [NUM_TAGS-1:0][SLOT_W-1:0] youngest_slot;
  logic [NUM_TAGS-1:0] unstarted_found;
  logic update_pending;

  assign count = tail_i - head_i;
  assign update_pending = val_q.valid || lost_q.valid || start_q.valid;

  always_comb begin
    youngest_found   = '0;
    youngest_started = '0;
    youngest_slot    = '0;
    unstarted_found  = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      for (int k = 1; k <= NUM_SLOTS; k++) begin
        logic [SLOT_W-1:0] idx;
        idx = tail_idx - SLOT_W'(k);
        if (((SLOT_W + 1)'(k) <= count) && holder_i[idx] && (tag_i[idx] == TAG_W'(t))) begin
          if (!youngest_found[t]) begin
            youngest_found[t]   = 1'b1;
            youngest_started[t] = started_i[idx];
            youngest_slot[t]    = idx;
          end
          if (!started_i[idx]) begin
            unstarted_found[t] = 1'b1;
          end
        end
      end
    end
  end

  // The record lags the ring by one cycle, so it is compared only when no
  // update is on its way
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_record
    a_placed_has_holder :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!update_pending && (record_q[t] == TAG_PLACED)) |->
      (youngest_found[t] && !youngest_started[t]));

    a_started_has_no_holder :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!update_pending && (record_q[t] == TAG_STARTED)) |-> !unstarted_found[t]);

    a_record_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      record_q[t] inside {TAG_NONE, TAG_PLACED, TAG_STARTED});
  end

  a_placed_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rej_q.valid && (record_q[rej_q.tag] == TAG_PLACED)) |-> hit_any);

  // The walk above, against the encoder, for the looked-up tag
  a_youngest_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rej_q.valid |-> ((hit_any == youngest_found[rej_q.tag]) &&
                     (!youngest_found[rej_q.tag] || (youngest == youngest_slot[rej_q.tag]))));
`endif

endmodule
