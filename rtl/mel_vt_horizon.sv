// Expiry horizon: earliest window start still usable, per epoch index
//
// Every candidate becomes an age (ticks before now, zero for a start in the
// future), and a registered tree keeps the largest age. Each level holds one
// compare, and the result is subtracted from the now of the first stage, so
// the horizon only lags and never runs ahead of a candidate. A start marked
// far takes the all-ones age, which wins the tree and marks the horizon far.
// An index that comes live again drops whatever its previous epoch left in
// the pipeline.
module mel_vt_horizon
  import mel_pkg::*;
#(
    parameter int unsigned NUM_CAND = NUM_SLOTS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  tsx_t                         now_i,
    input  logic     [         1:0]      live_i,
    input  logic     [         1:0]      restart_i,
    input  logic     [NUM_CAND-1:0][1:0] cand_valid_i,
    input  tsx_t     [NUM_CAND-1:0][1:0] cand_start_i,
    input  logic     [NUM_CAND-1:0][1:0] cand_far_i,
    input  logic     [         1:0]      next_valid_i,
    input  tsx_t     [         1:0]      next_start_i,
    input  tsx_t     [         1:0]      fixed_age_i,
    output horizon_t                     horizon_o
);

  localparam int unsigned AGE_W = TSX_W - 1;
  localparam int unsigned LEVELS = $clog2(NUM_CAND + 2);
  localparam int unsigned LEAVES = 2 ** LEVELS;
  localparam int unsigned DEPTH = LEVELS + 1;

  typedef logic [AGE_W-1:0] age_t;

  // A start that is not far is less than FAR_AGE + 2 ticks old and a fixed
  // age stays below 2^13, so only a far start reaches this age. The reset
  // value of the fixed ages is the same key and reads as far, which is
  // harmless because the horizon is invalid until they have settled.
  localparam age_t FAR_KEY = '1;

  function automatic age_t age_of(tsx_t now, tsx_t start);
    tsx_t diff;
    diff = now - start;
    return diff[TSX_W-1] ? '0 : diff[AGE_W-1:0];
  endfunction

  function automatic age_t max_age(age_t a, age_t b);
    return (a > b) ? a : b;
  endfunction

  age_t [      1:0][LEVELS:0][LEAVES-1:0] tree_q;
  tsx_t [DEPTH-1:0]                       now_stage;
  logic [DEPTH-1:0][     1:0]             live_stage;

  // Now and live along the tree
  mel_delay_line #(
      .T    (tsx_t),
      .DEPTH(DEPTH)
  ) u_now (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_i   (now_i),
      .stage_o(now_stage)
  );

  // A restarted index could otherwise show its previous epoch's horizon for
  // DEPTH cycles, which may lie after the first corrected hits of the new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_stage <= '0;
    end else begin
      live_stage[0] <= live_i & ~restart_i;
      for (int d = 1; d < DEPTH; d++) begin
        live_stage[d] <= live_stage[d-1] & ~restart_i;
      end
    end
  end

  // Leaves and tree
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        for (int i = 0; i < LEAVES; i++) begin
          if (i < NUM_CAND) begin
            if (!cand_valid_i[i][e]) begin
              tree_q[e][0][i] <= '0;
            end else if (cand_far_i[i][e]) begin
              tree_q[e][0][i] <= FAR_KEY;
            end else begin
              tree_q[e][0][i] <= age_of(now_i, cand_start_i[i][e]);
            end
          end else if (i == NUM_CAND) begin
            tree_q[e][0][i] <= next_valid_i[e] ? age_of(now_i, next_start_i[e]) : '0;
          end else if (i == NUM_CAND + 1) begin
            tree_q[e][0][i] <= fixed_age_i[e][AGE_W-1:0];
          end else begin
            tree_q[e][0][i] <= '0;
          end
        end
        for (int l = 1; l <= LEVELS; l++) begin
          for (int i = 0; i < (LEAVES >> l); i++) begin
            tree_q[e][l][i] <= max_age(tree_q[e][l-1][2*i], tree_q[e][l-1][2*i+1]);
          end
        end
      end
    end
  end

  // Registered output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_o <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        horizon_o.valid[e]    <= live_stage[DEPTH-1][e] && !restart_i[e];
        horizon_o.far_past[e] <= live_stage[DEPTH-1][e] && !restart_i[e] &&
                                 (tree_q[e][LEVELS][0] == FAR_KEY);
        horizon_o.time_x[e]   <= now_stage[DEPTH-1] - tsx_t'(tree_q[e][LEVELS][0]);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < 2; e++) begin : g_assert
    a_fixed_age_range :
    assert property (@(posedge clk) disable iff (!rst_n) !fixed_age_i[e][TSX_W-1]);

    // A far horizon's time is the oldest the tree can express, and the
    // sources do not read it
    a_horizon_not_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
      (horizon_o.valid[e] && !horizon_o.far_past[e]) |-> !tsx_before(
        now_stage[0], horizon_o.time_x[e]
    ));

    a_far_only_when_valid :
    assert property (@(posedge clk) disable iff (!rst_n) horizon_o.far_past[e] |-> horizon_o.valid[e]);

    // The output shows the candidates of DEPTH + 1 cycles before
    for (genvar i = 0; i < NUM_CAND; i++) begin : g_cand
      a_far_candidate_far :
      assert property (@(posedge clk) disable iff (!rst_n)
        (horizon_o.valid[e] && $past(cand_valid_i[i][e] && cand_far_i[i][e], DEPTH + 1)) |->
        horizon_o.far_past[e]);

      a_not_ahead_of_candidate :
      assert property (@(posedge clk) disable iff (!rst_n)
        (horizon_o.valid[e] && !horizon_o.far_past[e] &&
         $past(cand_valid_i[i][e] && !cand_far_i[i][e], DEPTH + 1)) |->
        !tsx_before($past(cand_start_i[i][e], DEPTH + 1), horizon_o.time_x[e]));
    end

    a_not_ahead_of_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      (horizon_o.valid[e] && !horizon_o.far_past[e] && $past(next_valid_i[e], DEPTH + 1)) |->
      !tsx_before($past(next_start_i[e], DEPTH + 1), horizon_o.time_x[e]));

    // The next slice start is refreshed at least once per slice and never
    // comes near the far age, so it needs no far mark of its own. In the
    // switch cycle that starts a triggerless epoch it still holds the start
    // of the index's previous epoch, but the index is not yet live here, so
    // that candidate never reaches a valid horizon.
    a_next_start_young :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_i[e] && next_valid_i[e] |-> (tsx_t'(now_i - next_start_i[e]) < tsx_t'(FAR_AGE)) ||
                          tsx_before(now_i, next_start_i[e]));
  end
`endif

endmodule
