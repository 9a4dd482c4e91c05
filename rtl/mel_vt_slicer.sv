// Triggerless slice generator of one epoch index
//
// We keep the next slice of the epoch and offer it once its window is
// complete. After every change of the slice we walk a short settle sequence
// (end, clamp to the epoch's last tick, due time) before offering it again,
// which is cheap because slices are at least 256 ticks apart. With FINE_EN
// set, corrected times reach OFF_MARGIN ticks across the epoch boundary, so
// the tiling starts that much before the switch and ends that much after.
module mel_vt_slicer
  import mel_pkg::*;
#(
    parameter logic IDX = 1'b0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  tsx_t                now_i,
    input  logic                cur_idx_i,
    input  logic                switch_i,
    input  logic                live_i,
    input  mode_e               mode_i,
    input  logic  [SLICE_W-1:0] slice_len_i,
    input  logic  [  DFE_W-1:0] dfe_i,
    input  logic                fine_en_i,
    input  ts_t                 base_i,
    output logic                req_valid_o,
    input  logic                req_take_i,
    output tsx_t                req_start_o,
    output logic  [  WIN_W-1:0] req_width_o,
    output ts_t                 req_v_ts_o,
    output logic                next_valid_o,
    output tsx_t                next_start_o
);

  typedef enum logic [2:0] {
    STEP_READY,
    STEP_LOAD,
    STEP_END,
    STEP_CLAMP,
    STEP_DUE
  } step_e;

  step_e             step_q;
  tsx_t              start_q;
  tsx_t              end_q;
  tsx_t              due_q;
  tsx_t              limit_q;
  logic              limit_valid_q;
  logic              final_q;
  logic              done_q;
  logic              ready_q;
  logic  [WIN_W-1:0] width_q;
  ts_t               v_ts_q;
  tsx_t              len_m1_q;
  tsx_t              dfe_m_q;
  tsx_t              margin_q;
  logic              enable;

  tsx_t              limit_at_switch;
  logic              end_known;

  assign enable = live_i && (mode_i == MODE_TRIGGERLESS) && !done_q;

  // Last tick of a retiring epoch's corrected range
  assign limit_at_switch = now_i - tsx_t'(1) + margin_q;
  assign end_known = (step_q == STEP_CLAMP) || (step_q == STEP_DUE) || (step_q == STEP_READY);

  // Bank constants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_m1_q <= '0;
      dfe_m_q  <= '0;
      margin_q <= '0;
    end else begin
      len_m1_q <= tsx_t'(slice_len_i) - tsx_t'(1);
      dfe_m_q  <= tsx_t'(dfe_i) + tsx_t'(M_IN) + (fine_en_i ? tsx_t'(OFF_MARGIN) : tsx_t'(0));
      margin_q <= fine_en_i ? tsx_t'(OFF_MARGIN) : tsx_t'(0);
    end
  end

  // Slice state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q        <= STEP_LOAD;
      start_q       <= '0;
      end_q         <= '0;
      due_q         <= '0;
      limit_q       <= '0;
      limit_valid_q <= 1'b0;
      final_q       <= 1'b0;
      done_q        <= 1'b0;
      ready_q       <= 1'b0;
      width_q       <= '0;
      v_ts_q        <= '0;
    end else begin
      ready_q <= 1'b0;

      case (step_q)
        // The bank constants hold their reset value in the first cycle, so
        // the first slice after reset waits one cycle for its length.
        STEP_LOAD: begin
          step_q <= STEP_END;
        end
        STEP_END: begin
          end_q  <= start_q + len_m1_q;
          step_q <= STEP_CLAMP;
        end
        STEP_CLAMP: begin
          if (limit_valid_q && !tsx_before(end_q, limit_q)) begin
            end_q   <= limit_q;
            final_q <= 1'b1;
          end
          step_q <= STEP_DUE;
        end
        STEP_DUE: begin
          due_q   <= end_q + dfe_m_q;
          width_q <= WIN_W'(end_q - start_q);
          v_ts_q  <= start_q[TS_W-1:0] - base_i;
          step_q  <= STEP_READY;
        end
        default: begin
          ready_q <= enable && !req_take_i && !tsx_before(now_i, due_q);
        end
      endcase

      // Slice taken
      if (req_take_i) begin
        if (final_q) begin
          done_q <= 1'b1;
        end else begin
          start_q <= end_q + tsx_t'(1);
          step_q  <= STEP_END;
        end
      end

      // Epoch switch
      // The bank of a live index is locked, so the margin read here holds
      // for the whole life of the epoch.
      if (switch_i && (cur_idx_i == IDX)) begin
        start_q       <= now_i - margin_q;
        limit_valid_q <= 1'b0;
        final_q       <= 1'b0;
        done_q        <= 1'b0;
        ready_q       <= 1'b0;
        step_q        <= STEP_END;
      end else if (switch_i) begin
        limit_q       <= limit_at_switch;
        limit_valid_q <= 1'b1;

        // A slice whose end is known and lies before the new limit keeps its
        // place, so one that is complete in the ticks after the switch is
        // still offered on the tick after it is complete. Any other slice
        // is walked again to be clamped, and cannot be complete that soon.
        if (!(end_known && tsx_before(end_q, limit_at_switch))) begin
          ready_q <= 1'b0;
          step_q  <= STEP_END;
        end
      end
    end
  end

  assign req_valid_o  = ready_q;
  assign req_start_o  = start_q;
  assign req_width_o  = width_q;
  assign req_v_ts_o   = v_ts_q;
  assign next_valid_o = enable;
  assign next_start_o = start_q;

`ifndef SYNTHESIS
  // First slice after reset
  logic first_slice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_slice_q <= 1'b1;
    end else if (req_take_i || switch_i) begin
      first_slice_q <= 1'b0;
    end
  end

  a_first_slice_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ready_q && first_slice_q) |->
      (start_q == '0) && (end_q == tsx_t'(slice_len_i) - tsx_t'(1)));

  a_take_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) req_take_i |-> ready_q);

  a_slice_fits_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_q |-> ((end_q - start_q) < tsx_t'(2 ** WIN_W)));

  a_final_on_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ready_q && final_q) |-> (limit_valid_q && (end_q == limit_q)));

  // Tiling of the corrected range
  // We note where the epoch's range starts and ends from the switch ticks and
  // the bank, and the end of the last slice taken, and check every slice
  // against them.
  logic tile_next_valid_q;
  tsx_t tile_next_q;
  logic tile_last_valid_q;
  tsx_t tile_last_q;
  tsx_t bank_margin;

  assign bank_margin = fine_en_i ? tsx_t'(OFF_MARGIN) : tsx_t'(0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_next_valid_q <= 1'b1;
      tile_next_q       <= '0;
      tile_last_valid_q <= 1'b0;
      tile_last_q       <= '0;
    end else begin
      if (req_take_i) begin
        tile_next_q       <= end_q + tsx_t'(1);
        tile_next_valid_q <= !final_q;
      end
      if (switch_i && (cur_idx_i == IDX)) begin
        tile_next_q       <= now_i - bank_margin;
        tile_next_valid_q <= 1'b1;
        tile_last_valid_q <= 1'b0;
      end else if (switch_i) begin
        tile_last_q       <= now_i - tsx_t'(1) + bank_margin;
        tile_last_valid_q <= 1'b1;
      end
    end
  end

  a_slice_no_gap_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_take_i |-> (tile_next_valid_q && (start_q == tile_next_q)));

  a_slice_within_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_take_i && tile_last_valid_q) |-> !tsx_before(
      tile_last_q, end_q
  ));

  a_last_slice_at_range_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_take_i && final_q) |-> (tile_last_valid_q && (end_q == tile_last_q)));

  // The release must wait for the last slice, which ends m ticks after the
  // old epoch's last tick
  logic live_prev_q;
  logic slices_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_prev_q   <= 1'b0;
      slices_left_q <= 1'b0;
    end else begin
      live_prev_q   <= live_i;
      slices_left_q <= (mode_i == MODE_TRIGGERLESS) && limit_valid_q && !done_q;
    end
  end

  a_release_after_last_slice :
  assert property (@(posedge clk) disable iff (!rst_n) (!live_i && live_prev_q) |-> !slices_left_q);

  a_margin_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    (live_i && !switch_i) |-> (margin_q == bank_margin));
`endif

endmodule
