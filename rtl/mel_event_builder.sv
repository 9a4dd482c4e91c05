// Event builder
//
// We take the oldest slot from the validation table, send its header, then
// drain the readout queue of every nonempty source in source order up to that
// source's marker, and close with loss words, the trailer and the run words.
// A slot rejected by the second-level trigger sends one Run word instead of
// its header and drains its sources without sending or counting anything.
// The queue heads come through a registered 72-way mux, so one source is
// popped at most every other cycle.
module mel_event_builder
  import mel_pkg::*;
#(
    parameter  int unsigned NUM_SRC = NUM_SRC_MAX,
    parameter  int unsigned NUM_DC  = NUM_DC_MAX,
    parameter  type         slot_t  = slot_info_t,
    parameter  type         rq_t    = rq_word_t,
    parameter  type         out_t   = evt_word_t,
    localparam int unsigned SEL_W   = $clog2(NUM_SRC)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  slot_t                    slot_i,
    output logic                     slot_start_o,
    output logic                     slot_done_o,
    input  rq_t        [NUM_SRC-1:0] rq_word_i,
    input  logic       [NUM_SRC-1:0] rq_valid_i,
    output logic       [NUM_SRC-1:0] rq_pop_o,
    output out_t                     evt_o,
    output logic                     evt_valid_o,
    input  logic                     evt_ready_i,
    output trunc_evt_t               trunc_o
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_HEADER,
    ST_REJECT,
    ST_FIRST,
    ST_SOURCE,
    ST_TRAILER,
    ST_RUNS,
    ST_DRAIN,
    ST_DONE
  } state_e;

  state_e                   state_q;
  logic   [     SLOT_W-1:0] slot_idx_q;
  kind_e                    kind_q;
  logic                     vsrc_q;
  logic   [EPOCH_NUM_W-1:0] epoch_num_q;
  logic   [  EVT_NUM_W-1:0] evt_num_q;
  ts_t                      v_ts_q;
  logic   [            1:0] lanes_q;
  logic   [    NUM_SRC-1:0] pending_q;
  logic                     next_any;
  logic   [      SEL_W-1:0] next_idx;
  logic                     next_any_q;
  logic   [      SEL_W-1:0] next_idx_q;
  logic   [      SEL_W-1:0] sel_q;
  logic                     mux_valid_q;
  rq_t                      mux_word_q;
  logic                     stale_q;
  logic   [  HIT_CNT_W-1:0] hits_sent_q;
  logic   [           15:0] hits_matched_q;
  logic   [ LOSS_CNT_W-1:0] trunc_cnt_q;
  logic                     any_trunc_q;
  logic                     any_overflow_q;
  logic   [            1:0] run_idx_q;
  logic                     sop_pending_q;
  logic                     rejected_q;

  // Output FIFO
  out_t                     push_word;
  logic                     push;
  logic                     room;
  logic   [  OUT_CNT_W-1:0] out_count;
  logic                     out_ready;

  // Readout-queue mux, registered on both sides
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_valid_q <= 1'b0;
      mux_word_q  <= '0;
    end else begin
      mux_valid_q <= rq_valid_i[sel_q];
      mux_word_q  <= rq_word_i[sel_q];
    end
  end

  // Next nonempty source, registered after the 72-input encoder
  mel_prio_enc #(
      .WIDTH(NUM_SRC)
  ) u_next_source (
      .req_i(pending_q),
      .any_o(next_any),
      .idx_o(next_idx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_any_q <= 1'b0;
      next_idx_q <= '0;
    end else begin
      next_any_q <= next_any;
      next_idx_q <= next_idx;
    end
  end

  // Word decode
  logic                  can_pop;
  logic                  pop;
  logic                  is_marker;
  logic [LOSS_CNT_W-1:0] overflow;
  logic                  under_cap;
  logic                  need_loss;
  logic [LOSS_CNT_W-1:0] trunc_total;
  logic [     SRC_W-1:0] word_src;
  logic [           2:0] run_left;
  logic [           1:0] run_pick;
  logic                  run_last;
  logic                  run_any;

  assign room = (out_count != OUT_CNT_W'(OUT_DEPTH));
  assign can_pop = (state_q == ST_SOURCE) && !stale_q && mux_valid_q && room;
  assign pop = can_pop;
  assign is_marker = mux_word_q.marker;
  assign overflow = mux_word_q.word[LOSS_CNT_W-1:0];
  assign under_cap = (hits_sent_q != HIT_CNT_W'(HIT_CAP));
  assign trunc_total = trunc_cnt_q;
  assign need_loss = (overflow != '0) || (trunc_total != '0);
  assign word_src  = (sel_q < SEL_W'(NUM_DC)) ? SRC_W'(sel_q) :
                                                SRC_W'(sel_q) - SRC_W'(NUM_DC) + SRC_W'(NUM_DC_MAX);

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_pop
    assign rq_pop_o[s] = pop && (sel_q == SEL_W'(s));
  end

  // Runs are read late, because the table may still add to them until start
  always_comb begin
    run_left = '0;
    for (int k = 0; k < 3; k++) begin
      run_left[k] = slot_i.runs[k].valid && (k >= int'(run_idx_q));
    end
    run_any = (run_left != '0);
    run_pick = run_left[0] ? 2'd0 : (run_left[1] ? 2'd1 : 2'd2);
    run_last = (run_pick == 2'd2) || ((run_pick == 2'd1) && !run_left[2]) ||
               ((run_pick == 2'd0) && (run_left[2:1] == '0));
  end

  // Words
  header_word_t  header;
  loss_word_t    loss;
  trailer_word_t trailer;
  run_word_t     run_word;
  run_word_t     reject_word;

  always_comb begin
    header                       = '0;
    header.wtype                 = WT_HEADER;
    header.kind                  = kind_q;
    header.vsrc                  = vsrc_q;
    header.epoch_num             = epoch_num_q;
    header.evt_num               = evt_num_q;
    header.v                     = v_ts_q;

    loss                         = '0;
    loss.wtype                   = WT_LOSS;
    loss.src                     = word_src;
    loss.overflow                = overflow;
    loss.truncated               = trunc_total;

    trailer                      = '0;
    trailer.wtype                = WT_TRAILER;
    trailer.flags[TRL_TRUNCATED] = any_trunc_q;
    trailer.flags[TRL_OVERFLOW]  = any_overflow_q;
    trailer.hits_sent            = hits_sent_q;
    trailer.evt_num              = evt_num_q;
    trailer.hits_matched         = hits_matched_q;

    run_word                     = '0;
    run_word.wtype               = WT_RUN;
    run_word.kind                = kind_e'(run_pick);
    run_word.flags               = slot_i.runs[run_pick].flags;
    run_word.first               = slot_i.runs[run_pick].first;
    run_word.count               = slot_i.runs[run_pick].count;

    reject_word                  = '0;
    reject_word.wtype            = WT_RUN;
    reject_word.kind             = KIND_VALIDATE;
    reject_word.rejected         = 1'b1;
    reject_word.first            = evt_num_q;
    reject_word.count            = RUN_CNT_W'(1);
  end

  // Push selection
  always_comb begin
    push      = 1'b0;
    push_word = '0;
    case (state_q)
      ST_HEADER: begin
        push                  = room;
        push_word.word        = word_t'(header);
        push_word.sop         = 1'b1;
        push_word.lanes_valid = 1'b1;
        push_word.lanes_m1    = lanes_q;
      end
      ST_REJECT: begin
        push           = room;
        push_word.word = word_t'(reject_word);
        push_word.sop  = 1'b1;
        // The slot's own runs, if any, come after the drain
        push_word.eop  = !run_any;
      end
      ST_SOURCE: begin
        if (pop && !rejected_q) begin
          push           = is_marker ? need_loss : under_cap;
          push_word.word = is_marker ? word_t'(loss) : mux_word_q.word;
        end
      end
      ST_TRAILER: begin
        push           = room && !rejected_q;
        push_word.word = word_t'(trailer);
        push_word.eop  = !run_any;
      end
      ST_RUNS: begin
        push           = room && run_any;
        push_word.word = word_t'(run_word);
        push_word.sop  = sop_pending_q;
        push_word.eop  = run_last;
      end
      default: ;
    endcase
  end

  mel_fifo #(
      .T    (out_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(push),
      .wr_ready_o(out_ready),
      .wr_data_i (push_word),
      .rd_valid_o(evt_valid_o),
      .rd_ready_i(evt_ready_i),
      .rd_data_o (evt_o),
      .count_o   (out_count)
  );

  assign slot_start_o = (state_q == ST_IDLE) && slot_i.valid;
  assign slot_done_o  = (state_q == ST_DONE);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      slot_idx_q     <= '0;
      kind_q         <= KIND_VALIDATE;
      vsrc_q         <= 1'b0;
      epoch_num_q    <= '0;
      evt_num_q      <= '0;
      v_ts_q         <= '0;
      lanes_q        <= '0;
      pending_q      <= '0;
      sel_q          <= '0;
      stale_q        <= 1'b1;
      hits_sent_q    <= '0;
      hits_matched_q <= '0;
      trunc_cnt_q    <= '0;
      any_trunc_q    <= 1'b0;
      any_overflow_q <= 1'b0;
      run_idx_q      <= '0;
      sop_pending_q  <= 1'b0;
      rejected_q     <= 1'b0;
    end else begin
      stale_q <= pop;

      case (state_q)
        ST_IDLE: begin
          if (slot_i.valid) begin
            slot_idx_q     <= slot_i.slot;
            kind_q         <= slot_i.kind;
            vsrc_q         <= slot_i.vsrc;
            epoch_num_q    <= slot_i.epoch_num;
            evt_num_q      <= slot_i.evt_num;
            v_ts_q         <= slot_i.v_ts;
            lanes_q        <= slot_i.lanes_m1;
            pending_q      <= slot_i.run_only ? '0 : slot_i.nonempty[NUM_SRC-1:0];
            hits_sent_q    <= '0;
            hits_matched_q <= '0;
            trunc_cnt_q    <= '0;
            any_trunc_q    <= 1'b0;
            any_overflow_q <= 1'b0;
            run_idx_q      <= '0;
            sop_pending_q  <= slot_i.run_only;
            rejected_q     <= slot_i.rejected;
            if (slot_i.run_only) begin
              state_q <= ST_RUNS;
            end else if (slot_i.rejected) begin
              state_q <= ST_REJECT;
            end else begin
              state_q <= ST_HEADER;
            end
          end
        end

        ST_HEADER, ST_REJECT: begin
          if (room) begin
            state_q <= ST_FIRST;
          end
        end

        // The encoder has seen the new nonempty vector by now
        ST_FIRST: begin
          if (next_any_q) begin
            sel_q                 <= next_idx_q;
            pending_q[next_idx_q] <= 1'b0;
            stale_q               <= 1'b1;
            state_q               <= ST_SOURCE;
          end else begin
            state_q <= ST_TRAILER;
          end
        end

        // A drained slot counts no hits and reports no truncation
        ST_SOURCE: begin
          if (!rejected_q) begin
            if (pop && !is_marker) begin
              if (hits_matched_q != '1) begin
                hits_matched_q <= hits_matched_q + 1'b1;
              end
              if (under_cap) begin
                hits_sent_q <= hits_sent_q + 1'b1;
              end else begin
                any_trunc_q <= 1'b1;
                if (trunc_cnt_q != '1) begin
                  trunc_cnt_q <= trunc_cnt_q + 1'b1;
                end
              end
            end
          end
          if (pop && is_marker) begin
            trunc_cnt_q <= '0;
            if (overflow != '0) begin
              any_overflow_q <= 1'b1;
            end
            if (next_any_q) begin
              sel_q                 <= next_idx_q;
              pending_q[next_idx_q] <= 1'b0;
              stale_q               <= 1'b1;
            end else begin
              state_q <= ST_TRAILER;
            end
          end
        end

        ST_TRAILER: begin
          if (room) begin
            state_q <= run_any ? ST_RUNS : ST_DRAIN;
          end
        end

        ST_RUNS: begin
          if (!run_any) begin
            state_q <= ST_DRAIN;
          end else if (room) begin
            sop_pending_q <= 1'b0;
            run_idx_q     <= run_pick + 1'b1;
            if (run_last) begin
              state_q <= ST_DRAIN;
            end
          end
        end

        // Wait until the framer has taken the last word of the slot
        ST_DRAIN: begin
          if (!evt_valid_o) begin
            state_q <= ST_DONE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Truncation report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_o <= '0;
    end else begin
      trunc_o.valid <= pop && is_marker && (trunc_cnt_q != '0);
      trunc_o.src   <= word_src;
      trunc_o.count <= trunc_cnt_q;
    end
  end

`ifndef SYNTHESIS
  logic       in_slot_q;
  word_type_e push_type;

  assign push_type = word_type_e'(push_word.word[WORD_W-1-:4]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot_q <= 1'b0;
    end else if (slot_start_o) begin
      in_slot_q <= 1'b1;
    end else if (slot_done_o) begin
      in_slot_q <= 1'b0;
    end
  end

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) slot_done_o |-> in_slot_q);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start_o |-> !in_slot_q);

  a_marker_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (mux_word_q.slot == slot_idx_q));

  a_pop_valid_queue :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> rq_valid_i[sel_q]);

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> out_ready);

  a_reject_only_validate :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_start_o && slot_i.rejected |-> !slot_i.run_only && slot_i.kind == KIND_VALIDATE);

  a_reject_no_hit_or_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
    rejected_q && (state_q == ST_SOURCE) |-> !push);

  a_reject_only_run_words :
  assert property (@(posedge clk) disable iff (!rst_n) rejected_q && push |-> push_type == WT_RUN);

  a_reject_no_truncation :
  assert property (@(posedge clk) disable iff (!rst_n)
    rejected_q && pop |-> trunc_cnt_q == '0 && hits_matched_q == '0);

  a_run_only_has_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((state_q == ST_RUNS) && sop_pending_q) |-> run_any);
`endif

endmodule
