// Input checks of a double column or a strip group
//
// An accepted hit passes three registered stages: capture, then the mask
// lookup in the bank of its epoch index with its age at the handshake, then
// the liveness, mask, hot and late checks in that order and the extension of
// T to the internal timeline. A hit is live when its index was live at its
// acceptance tick and still holds the same epoch in the check stage. Each hit leaves with
// exactly one outcome. The parent supplies the hot bit in the check stage,
// and with CLOSE_TICK set we also carry the cluster close tick
// T_x + D_fe + CLUSTER_CLOSE. With FINE_TIME set (pixels) the region offset
// is read beside the mask bit, and t_x_o and fine_o carry {T_x, F} - sext(O)
// while the late check keeps the raw age.
module mel_source_check
  import mel_pkg::*;
#(
    parameter int unsigned MASK_BITS = PIXELS_PER_DC,
    parameter bit CLOSE_TICK = 1'b0,
    parameter bit FINE_TIME = 1'b0,
    localparam int unsigned INDEX_W = $clog2(MASK_BITS),
    localparam int unsigned STAGES = 3,
    localparam int unsigned FLIGHT_W = $clog2(STAGES + 1)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          hit_valid_i,
    input  logic       [ INDEX_W-1:0]                     hit_index_i,
    input  logic                                          hit_epoch_i,
    input  ts_t                                           hit_t_i,
    input  logic       [   TOT_W-1:0]                     hit_tot_i,
    // verilator lint_off UNUSEDSIGNAL
    // Strips carry no fine code and have no offsets.
    input  fine_t                                         hit_fine_i,
    input  offset_t    [         1:0][REGIONS_PER_DC-1:0] offset_i,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL
    // Only now and the per-epoch timestamps are needed on the hit path, and
    // strips ignore FINE_EN.
    input  time_info_t                                    time_info_i,
    input  src_cfg_t                                      src_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [         1:0][     MASK_BITS-1:0] mask_i,
    input  logic                                          check_hot_i,
    output logic                                          check_pass_o,
    output logic                                          check_epoch_o,
    output logic       [FLIGHT_W-1:0]                     in_flight_o,
    output logic                                          pass_o,
    output logic                                          late_o,
    output logic                                          masked_o,
    output logic                                          hot_o,
    output logic                                          no_epoch_o,
    output logic       [ INDEX_W-1:0]                     index_o,
    output logic       [   TOT_W-1:0]                     tot_o,
    output logic                                          epoch_o,
    output tsx_t                                          t_x_o,
    output fine_t                                         fine_o,
    output tsx_t                                          close_o
);

  // Live bits and epoch turns of the tick on the time bus
  logic [1:0] bus_live_q;
  logic [1:0] bus_turn_q;
  logic [1:0] lead_turn;

  assign lead_turn = {epoch_turn(time_info_i.epoch_num[1]), epoch_turn(time_info_i.epoch_num[0])};

  // time_info leads the time bus by one tick, so last cycle's live bits are
  // those of the tick shown now. Out of reset only index 0 is live, as in the
  // timebase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_live_q <= 2'b01;
      bus_turn_q <= '0;
    end else begin
      bus_live_q <= src_cfg_i.live;
      bus_turn_q <= lead_turn;
    end
  end

  // Capture stage
  logic               in_valid_q;
  logic [INDEX_W-1:0] in_index_q;
  logic               in_epoch_q;
  logic               in_accept_live_q;
  logic               in_accept_turn_q;
  ts_t                in_t_q;
  logic [  TOT_W-1:0] in_tot_q;
  tsx_t               in_lead_now_q;
  ts_t                in_lead_ts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= hit_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid_i) begin
      in_index_q       <= hit_index_i;
      in_epoch_q       <= hit_epoch_i;
      in_accept_live_q <= bus_live_q[hit_epoch_i];
      in_accept_turn_q <= bus_turn_q[hit_epoch_i];
      in_t_q           <= hit_t_i;
      in_tot_q         <= hit_tot_i;
      in_lead_now_q    <= time_info_i.now;
      in_lead_ts_q     <= time_info_i.ts[hit_epoch_i];
    end
  end

  // Mask and age stage
  logic [MASK_BITS-1:0] in_mask_bits;
  ts_t                  in_age;
  logic [    DFE_W-1:0] in_dfe;

  // time_info leads by one tick, so adding the complement of T subtracts that
  // tick as well and gives the age at the handshake in one adder.
  assign in_mask_bits = mask_i[in_epoch_q];
  assign in_age       = in_lead_ts_q + ~in_t_q;
  assign in_dfe       = src_cfg_i.dfe[in_epoch_q];

  logic               check_valid_q;
  logic [INDEX_W-1:0] check_index_q;
  logic [  TOT_W-1:0] check_tot_q;
  logic               check_epoch_q;
  logic               check_accept_live_q;
  logic               check_accept_turn_q;
  ts_t                check_age_q;
  logic [  DFE_W-1:0] check_dfe_q;
  logic               check_masked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      check_index_q       <= in_index_q;
      check_tot_q         <= in_tot_q;
      check_epoch_q       <= in_epoch_q;
      check_accept_live_q <= in_accept_live_q;
      check_accept_turn_q <= in_accept_turn_q;
      check_age_q         <= in_age;
      check_dfe_q         <= in_dfe;
      check_masked_q      <= in_mask_bits[in_index_q];
    end
  end

  // Liveness and late check
  logic  check_live;
  logic  check_kept;
  logic  check_late;
  tsx_t  check_t_x;
  fine_t check_fine;

  // A new index is already live here for hits accepted up to three ticks
  // before the epoch starts, so we also need it live at the acceptance tick
  // to keep stale hits of the released epoch out. The current bit is the
  // release cut. A released index can be live again here with a new epoch
  // while its old one still shows at the acceptance tick, so the epoch turn
  // must match as well.
  assign check_live = check_accept_live_q && src_cfg_i.live[check_epoch_q] &&
      (check_accept_turn_q == lead_turn[check_epoch_q]);
  assign check_kept = check_valid_q && check_live && !check_masked_q && !check_hot_i;
  assign check_late = check_age_q > TS_W'(check_dfe_q);

  // Time extension and offset correction
  if (FINE_TIME) begin : g_fine
    localparam int unsigned FINE_TIME_W = TSX_W + FINE_W;

    logic    [   REGION_W-1:0] in_region;
    fine_t                     in_fine_q;
    offset_t                   in_offset;
    logic    [FINE_TIME_W-1:0] check_base_q;
    logic    [FINE_TIME_W-1:0] check_fine_time;

    always_ff @(posedge clk) begin
      if (hit_valid_i) begin
        in_fine_q <= hit_fine_i;
      end
    end

    assign in_region = in_index_q[INDEX_W-1-:REGION_W];
    assign in_offset = src_cfg_i.fine_en[in_epoch_q] ? offset_i[in_epoch_q][in_region] : '0;

    // The offset is taken off {now, F} here and the age in the check stage,
    // so the correction adds no stage. Adding the complement of {age, 4'hF}
    // subtracts age + 1 ticks, the extra tick being the time_info lead.
    always_ff @(posedge clk) begin
      if (in_valid_q) begin
        check_base_q <= {in_lead_now_q, in_fine_q} -
            {{(FINE_TIME_W - OFFSET_W) {in_offset[OFFSET_W-1]}}, in_offset};
      end
    end

    assign check_fine_time = check_base_q + ~{TSX_W'(check_age_q), {FINE_W{1'b1}}};
    assign check_t_x       = check_fine_time[FINE_TIME_W-1:FINE_W];
    assign check_fine      = check_fine_time[FINE_W-1:0];
  end else begin : g_raw
    tsx_t check_lead_now_q;

    always_ff @(posedge clk) begin
      if (in_valid_q) begin
        check_lead_now_q <= in_lead_now_q;
      end
    end

    assign check_t_x  = check_lead_now_q + ~TSX_W'(check_age_q);
    assign check_fine = '0;
  end

  assign check_pass_o  = check_kept && !check_late;
  assign check_epoch_o = check_epoch_q;

  logic                out_valid_q;
  logic                out_pass_q;
  logic                out_late_q;
  logic                out_masked_q;
  logic                out_hot_q;
  logic                out_no_epoch_q;
  logic  [INDEX_W-1:0] out_index_q;
  logic  [  TOT_W-1:0] out_tot_q;
  logic                out_epoch_q;
  tsx_t                out_t_x_q;
  fine_t               out_fine_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      out_pass_q     <= 1'b0;
      out_late_q     <= 1'b0;
      out_masked_q   <= 1'b0;
      out_hot_q      <= 1'b0;
      out_no_epoch_q <= 1'b0;
    end else begin
      out_valid_q    <= check_valid_q;
      out_no_epoch_q <= check_valid_q && !check_live;
      out_masked_q   <= check_valid_q && check_live && check_masked_q;
      out_hot_q      <= check_valid_q && check_live && !check_masked_q && check_hot_i;
      out_late_q     <= check_kept && check_late;
      out_pass_q     <= check_kept && !check_late;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_q) begin
      out_index_q <= check_index_q;
      out_tot_q   <= check_tot_q;
      out_epoch_q <= check_epoch_q;
      out_t_x_q   <= check_t_x;
      out_fine_q  <= check_fine;
    end
  end

  // Cluster close tick
  if (CLOSE_TICK) begin : g_close
    tsx_t check_close_base_q;
    tsx_t out_close_q;

    // The close tick is split as (now + D_fe + 3) - age so that each stage
    // has one adder.
    always_ff @(posedge clk) begin
      if (in_valid_q) begin
        check_close_base_q <= in_lead_now_q + TSX_W'(in_dfe) + TSX_W'(CLUSTER_CLOSE - TIME_LEAD);
      end
    end

    always_ff @(posedge clk) begin
      if (check_valid_q) begin
        out_close_q <= check_close_base_q - TSX_W'(check_age_q);
      end
    end

    assign close_o = out_close_q;
  end else begin : g_no_close
    assign close_o = '0;
  end

  // Outputs
  assign in_flight_o = FLIGHT_W'(in_valid_q) + FLIGHT_W'(check_valid_q) + FLIGHT_W'(out_valid_q);
  assign pass_o      = out_pass_q;
  assign late_o      = out_late_q;
  assign masked_o    = out_masked_q;
  assign hot_o       = out_hot_q;
  assign no_epoch_o  = out_no_epoch_q;
  assign index_o     = out_index_q;
  assign tot_o       = out_tot_q;
  assign epoch_o     = out_epoch_q;
  assign t_x_o       = out_t_x_q;
  assign fine_o      = out_fine_q;

`ifndef SYNTHESIS
  initial
    assert (TIME_LEAD == 1)
    else $fatal(1, "mel_source_check expects time_info to lead by one tick");

  logic [       4:0] outcome;
  logic [STAGES-1:0] accept_history_q;
  logic              accept_seen;
  tsx_t              out_age;
  tsx_t              out_dfe;
  tsx_t              check_raw_now_q;
  tsx_t              out_raw_t_x_q;
  tsx_t              out_check_dfe_q;

  // Live bits and full epoch numbers of the last cycles, newest first. The
  // oldest ones are of the acceptance tick of the hit in the output stage.
  typedef logic [1:0][EPOCH_NUM_W-1:0] epoch_nums_t;

  logic        [STAGES:0][1:0] live_history_q;
  epoch_nums_t [STAGES:0]      num_history_q;
  logic                        out_live_at_accept;
  logic                        out_live_at_check;
  logic                        out_same_epoch;
  logic                        check_live_at_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_history_q <= {(STAGES + 1) {2'b01}};
      num_history_q  <= '0;
    end else begin
      live_history_q <= {live_history_q[STAGES-1:0], src_cfg_i.live};
      num_history_q  <= {num_history_q[STAGES-1:0], time_info_i.epoch_num};
    end
  end

  assign out_live_at_accept   = live_history_q[STAGES][out_epoch_q];
  assign out_live_at_check    = live_history_q[0][out_epoch_q];
  assign out_same_epoch       = num_history_q[STAGES][out_epoch_q] == num_history_q[0][out_epoch_q];
  assign check_live_at_accept = live_history_q[STAGES-1][check_epoch_q];

  assign outcome     = {out_pass_q, out_late_q, out_hot_q, out_masked_q, out_no_epoch_q};
  assign accept_seen = accept_history_q[STAGES-1];
  assign out_age     = time_info_i.now - out_raw_t_x_q;
  assign out_dfe     = TSX_W'(src_cfg_i.dfe[out_epoch_q]);

  // Raw extended time beside the one that leaves
  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      check_raw_now_q <= in_lead_now_q;
    end
    if (check_valid_q) begin
      out_raw_t_x_q   <= check_raw_now_q - TSX_W'(check_age_q) - TSX_W'(TIME_LEAD);
      out_check_dfe_q <= TSX_W'(check_dfe_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[STAGES-2:0], hit_valid_i};
    end
  end

  // Every accepted hit gets exactly one outcome
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(outcome));

  a_outcome_per_hit :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid_i |-> ##STAGES outcome != '0);

  a_pass_registered :
  assert property (@(posedge clk) disable iff (!rst_n) check_pass_o |=> out_pass_q);

  a_outcome_needs_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (outcome != '0) |-> accept_seen);

  // Start cut at the acceptance tick, release cut in the check stage, and one
  // epoch on the index between the two
  a_no_epoch_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_q |-> out_no_epoch_q == !(out_live_at_accept && out_live_at_check && out_same_epoch));

  a_pass_live_at_accept :
  assert property (@(posedge clk) disable iff (!rst_n) out_pass_q |-> out_live_at_accept);

  a_check_pass_live_at_accept :
  assert property (@(posedge clk) disable iff (!rst_n) check_pass_o |-> check_live_at_accept);

  // Passed hits were stamped before the handshake and are not late
  a_pass_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_pass_q |-> (out_age >= TSX_W'(STAGES + TIME_LEAD)) &&
      (out_age <= out_dfe + TSX_W'(STAGES + TIME_LEAD)));

  // The late outcome follows the raw age
  a_late_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_q && !out_no_epoch_q && !out_masked_q && !out_hot_q |->
      out_late_q == (out_age > out_check_dfe_q + TSX_W'(STAGES + TIME_LEAD)));

  if (FINE_TIME) begin : g_fine_check
    localparam int unsigned FINE_TIME_W = TSX_W + FINE_W;

    fine_t                     check_raw_fine_q;
    offset_t                   check_offset_q;
    logic                      check_fine_en_q;
    fine_t                     out_raw_fine_q;
    offset_t                   out_offset_q;
    logic                      out_fine_en_q;
    logic    [FINE_TIME_W-1:0] out_raw_fine_time;
    logic    [FINE_TIME_W-1:0] out_applied;
    tsx_t                      out_shift;

    always_ff @(posedge clk) begin
      if (in_valid_q) begin
        check_raw_fine_q <= g_fine.in_fine_q;
        check_offset_q   <= offset_i[in_epoch_q][g_fine.in_region];
        check_fine_en_q  <= src_cfg_i.fine_en[in_epoch_q];
      end
      if (check_valid_q) begin
        out_raw_fine_q <= check_raw_fine_q;
        out_offset_q   <= check_offset_q;
        out_fine_en_q  <= check_fine_en_q;
      end
    end

    assign out_raw_fine_time = {out_raw_t_x_q, out_raw_fine_q};
    assign out_applied = out_fine_en_q ?
        {{(FINE_TIME_W - OFFSET_W) {out_offset_q[OFFSET_W-1]}}, out_offset_q} : '0;
    assign out_shift = t_x_o - out_raw_t_x_q + TSX_W'(OFF_MARGIN);

    // Corrected time is {T_x, F} - sext(O), and the raw one with FINE_EN clear
    a_fine_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_q |-> {t_x_o, fine_o} == out_raw_fine_time - out_applied);

    a_fine_off :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_q && !out_fine_en_q |-> t_x_o == out_raw_t_x_q && fine_o == out_raw_fine_q);

    a_fine_span :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_q |-> out_shift <= TSX_W'(2 * OFF_MARGIN));
  end else begin : g_raw_check
    a_raw_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_q |-> t_x_o == out_raw_t_x_q && fine_o == '0);
  end

  if (CLOSE_TICK) begin : g_close_check
    a_close_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_pass_q |-> close_o == out_raw_t_x_q + out_dfe + TSX_W'(CLUSTER_CLOSE));
  end
`endif

endmodule
