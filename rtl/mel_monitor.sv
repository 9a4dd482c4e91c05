// Rate and error counters with periodic service frames
//
// Every source has four 24-bit saturating counters and the block has
// eighteen global ones. At each service interval we capture one group of eight
// sources (or the global set) into a shift register, clear those counters in
// the same cycle, and send the head word and the 44-bit data words to the
// framer. Register reads see the counters through a two-stage select.
module mel_monitor
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SRC = NUM_SRC_MAX,
    parameter int unsigned NUM_DC  = NUM_DC_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Shared records carry fields meant for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  src_evt_t   [NUM_SRC-1:0] src_evt_i,
    input  trunc_evt_t               trunc_i,
    input  glb_evt_t                 glb_evt_i,
    input  logic                     refused_switch_i,
    input  logic                     refused_write_i,
    input  cmd_err_t                 cmd_err_i,
    input  logic       [        7:0] tmr_corr_i,
    input  logic       [  SRC_W+2:0] mon_sel_i,
    output logic       [  CNT_W-1:0] mon_value_o,
    output svc_word_t                svc_o,
    output logic                     svc_valid_o,
    input  logic                     svc_ready_i
);

  localparam int unsigned NUM_SG = NUM_SRC - NUM_DC;
  localparam int unsigned GROUP_SIZE = SVC_GROUP_SOURCES;
  localparam int unsigned NUM_GROUPS = (NUM_SRC + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned CNT_PER_SRC = 4;
  localparam int unsigned NUM_GLB = 18;
  localparam int unsigned GLB_INDEX_W = 5;
  localparam int unsigned DATA_BITS = 44;
  localparam int unsigned GROUP_CNTS = GROUP_SIZE * CNT_PER_SRC;
  localparam int unsigned FULL_WORDS = (GROUP_CNTS * CNT_W + DATA_BITS - 1) / DATA_BITS;
  localparam int unsigned LAST_SOURCES = NUM_SRC - (NUM_GROUPS - 1) * GROUP_SIZE;
  localparam int unsigned LAST_WORDS =
      (LAST_SOURCES * CNT_PER_SRC * CNT_W + DATA_BITS - 1) / DATA_BITS;
  localparam int unsigned GLB_WORDS = (NUM_GLB * CNT_W + DATA_BITS - 1) / DATA_BITS;
  localparam int unsigned STREAM_W = FULL_WORDS * DATA_BITS;
  localparam int unsigned INC_W = 16;
  localparam int unsigned SUM_W = $clog2(NUM_SRC + 1);
  localparam int unsigned PART_W = $clog2(GROUP_SIZE + 1);
  localparam logic [3:0] GLOBAL_GROUP = 4'd15;

  // Per-source counter index
  localparam int unsigned C_ACCEPTED = 0;
  localparam int unsigned C_OVERFLOW = 1;
  localparam int unsigned C_EXPIRED = 2;
  localparam int unsigned C_TRUNCATED = 3;

  // Source number as seen in hit words for internal position s
  function automatic logic [SRC_W-1:0] src_id(int unsigned s);
    return (s < NUM_DC) ? SRC_W'(s) : SRC_W'(NUM_DC_MAX + s - NUM_DC);
  endfunction

  // Input registers
  src_evt_t   [NUM_SRC-1:0] evt_q;
  trunc_evt_t               trunc_q;
  glb_evt_t                 glb_q;
  logic                     refused_switch_q;
  logic                     refused_write_q;
  cmd_err_t                 cmd_err_q;
  logic       [        7:0] tmr_corr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q            <= '0;
      trunc_q          <= '0;
      glb_q            <= '0;
      refused_switch_q <= 1'b0;
      refused_write_q  <= 1'b0;
      cmd_err_q        <= '0;
      tmr_corr_q       <= '0;
    end else begin
      evt_q            <= src_evt_i;
      trunc_q          <= trunc_i;
      glb_q            <= glb_evt_i;
      refused_switch_q <= refused_switch_i;
      refused_write_q  <= refused_write_i;
      cmd_err_q        <= cmd_err_i;
      tmr_corr_q       <= tmr_corr_i;
    end
  end

  // Late, masked, no-epoch and hot sums, one partial sum per group of sources
  logic [PART_W-1:0] late_part      [NUM_GROUPS];
  logic [PART_W-1:0] masked_part    [NUM_GROUPS];
  logic [PART_W-1:0] no_epoch_part  [NUM_GROUPS];
  logic [PART_W-1:0] hot_set_part   [NUM_GROUPS];
  logic [PART_W-1:0] hot_part       [NUM_GROUPS];
  logic [PART_W-1:0] late_part_q    [NUM_GROUPS];
  logic [PART_W-1:0] masked_part_q  [NUM_GROUPS];
  logic [PART_W-1:0] no_epoch_part_q[NUM_GROUPS];
  logic [PART_W-1:0] hot_set_part_q [NUM_GROUPS];
  logic [PART_W-1:0] hot_part_q     [NUM_GROUPS];
  logic [ SUM_W-1:0] late_sum;
  logic [ SUM_W-1:0] masked_sum;
  logic [ SUM_W-1:0] no_epoch_sum;
  logic [ SUM_W-1:0] hot_set_sum;
  logic [ SUM_W-1:0] hot_sum;
  logic [ SUM_W-1:0] late_sum_q;
  logic [ SUM_W-1:0] masked_sum_q;
  logic [ SUM_W-1:0] no_epoch_sum_q;
  logic [ SUM_W-1:0] hot_set_sum_q;
  logic [ SUM_W-1:0] hot_sum_q;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      late_part[g]     = '0;
      masked_part[g]   = '0;
      no_epoch_part[g] = '0;
      hot_set_part[g]  = '0;
      hot_part[g]      = '0;
      for (int p = 0; p < GROUP_SIZE; p++) begin
        if (g * GROUP_SIZE + p < NUM_SRC) begin
          late_part[g]     = late_part[g] + PART_W'(evt_q[g*GROUP_SIZE+p].late);
          masked_part[g]   = masked_part[g] + PART_W'(evt_q[g*GROUP_SIZE+p].masked);
          no_epoch_part[g] = no_epoch_part[g] + PART_W'(evt_q[g*GROUP_SIZE+p].no_epoch);
          hot_set_part[g]  = hot_set_part[g] + PART_W'(evt_q[g*GROUP_SIZE+p].hot_set);
          hot_part[g]      = hot_part[g] + PART_W'(evt_q[g*GROUP_SIZE+p].hot);
        end
      end
    end
  end

  always_comb begin
    late_sum     = '0;
    masked_sum   = '0;
    no_epoch_sum = '0;
    hot_set_sum  = '0;
    hot_sum      = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      late_sum     = late_sum + SUM_W'(late_part_q[g]);
      masked_sum   = masked_sum + SUM_W'(masked_part_q[g]);
      no_epoch_sum = no_epoch_sum + SUM_W'(no_epoch_part_q[g]);
      hot_set_sum  = hot_set_sum + SUM_W'(hot_set_part_q[g]);
      hot_sum      = hot_sum + SUM_W'(hot_part_q[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        late_part_q[g]     <= '0;
        masked_part_q[g]   <= '0;
        no_epoch_part_q[g] <= '0;
        hot_set_part_q[g]  <= '0;
        hot_part_q[g]      <= '0;
      end
      late_sum_q     <= '0;
      masked_sum_q   <= '0;
      no_epoch_sum_q <= '0;
      hot_set_sum_q  <= '0;
      hot_sum_q      <= '0;
    end else begin
      late_part_q     <= late_part;
      masked_part_q   <= masked_part;
      no_epoch_part_q <= no_epoch_part;
      hot_set_part_q  <= hot_set_part;
      hot_part_q      <= hot_part;
      late_sum_q      <= late_sum;
      masked_sum_q    <= masked_sum;
      no_epoch_sum_q  <= no_epoch_sum;
      hot_set_sum_q   <= hot_set_sum;
      hot_sum_q       <= hot_sum;
    end
  end

  // Service frame state
  logic                  build;
  logic [           3:0] group_q;
  logic [NUM_GROUPS-1:0] clear_group;
  logic                  clear_global;

  // Per-source counters
  logic [     CNT_W-1:0] src_cnt_q    [NUM_SRC][CNT_PER_SRC];
  logic [     INC_W-1:0] src_inc      [NUM_SRC][CNT_PER_SRC];

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      src_inc[s][C_ACCEPTED]  = INC_W'(evt_q[s].accepted);
      src_inc[s][C_OVERFLOW]  = INC_W'(evt_q[s].overflow);
      src_inc[s][C_EXPIRED]   = INC_W'(evt_q[s].expired);
      src_inc[s][C_TRUNCATED] = (trunc_q.valid && trunc_q.src == src_id(s)) ? trunc_q.count : '0;
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    for (genvar c = 0; c < CNT_PER_SRC; c++) begin : g_cnt
      mel_sat_counter #(
          .CNT_W(CNT_W),
          .INC_W(INC_W)
      ) u_counter (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear_i(clear_group[s/GROUP_SIZE]),
          .inc_i  (src_inc[s][c]),
          .count_o(src_cnt_q[s][c])
      );
    end
  end

  // Global counters
  logic [CNT_W-1:0] glb_cnt_q[NUM_GLB];
  logic [INC_W-1:0] glb_inc  [NUM_GLB];

  always_comb begin
    glb_inc[0]  = INC_W'(glb_q.validation);
    glb_inc[1]  = INC_W'(glb_q.busy);
    glb_inc[2]  = INC_W'(glb_q.lost);
    glb_inc[3]  = INC_W'(late_sum_q);
    glb_inc[4]  = INC_W'(masked_sum_q);
    glb_inc[5]  = INC_W'(no_epoch_sum_q);
    glb_inc[6]  = INC_W'(cmd_err_q.crc);
    glb_inc[7]  = INC_W'(cmd_err_q.bad_opcode);
    glb_inc[8]  = INC_W'(cmd_err_q.broken);
    glb_inc[9]  = INC_W'(cmd_err_q.lock_loss);
    glb_inc[10] = INC_W'(refused_switch_q);
    glb_inc[11] = INC_W'(refused_write_q);
    glb_inc[12] = INC_W'(tmr_corr_q);
    glb_inc[13] = INC_W'(glb_q.reject_taken);
    glb_inc[14] = INC_W'(glb_q.reject_late);
    glb_inc[15] = INC_W'(glb_q.reject_unmatched);
    glb_inc[16] = INC_W'(hot_set_sum_q);
    glb_inc[17] = INC_W'(hot_sum_q);
  end

  for (genvar k = 0; k < NUM_GLB; k++) begin : g_glb
    mel_sat_counter #(
        .CNT_W(CNT_W),
        .INC_W(INC_W)
    ) u_counter (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear_i(clear_global),
        .inc_i  (glb_inc[k]),
        .count_o(glb_cnt_q[k])
    );
  end

  // Counter select for register reads
  logic                   sel_global;
  logic [      SRC_W-1:0] sel_src;
  logic [            1:0] sel_cnt;
  logic [GLB_INDEX_W-1:0] sel_index;
  logic [      CNT_W-1:0] group_value;
  logic [      CNT_W-1:0] group_value_q[NUM_GROUPS];
  logic [      CNT_W-1:0] glb_value_q;
  logic                   sel_global_q;

  assign sel_global = mon_sel_i[SRC_W+2];
  assign sel_src    = mon_sel_i[SRC_W+1:2];
  assign sel_cnt    = mon_sel_i[1:0];
  assign sel_index  = mon_sel_i[GLB_INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_value_q[g] <= '0;
      end
      glb_value_q  <= '0;
      sel_global_q <= 1'b0;
      mon_value_o  <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_value_q[g] <= '0;
        for (int p = 0; p < GROUP_SIZE; p++) begin
          if (g * GROUP_SIZE + p < NUM_SRC) begin
            if (sel_src == src_id(g * GROUP_SIZE + p)) begin
              group_value_q[g] <= src_cnt_q[g*GROUP_SIZE+p][sel_cnt];
            end
          end
        end
      end
      glb_value_q  <= (32'(sel_index) < NUM_GLB) ? glb_cnt_q[sel_index] : '0;
      sel_global_q <= sel_global;
      mon_value_o  <= sel_global_q ? glb_value_q : group_value;
    end
  end

  always_comb begin
    group_value = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_value = group_value | group_value_q[g];
    end
  end

  // Service interval timer
  logic [15:0] interval;
  logic [15:0] elapsed_q;
  logic        due;
  logic        pending_q;
  logic        active_q;

  assign interval = cfg_i.glb.svc_interval;
  assign due      = (interval != '0) && (elapsed_q + 16'd1 >= interval);
  assign build    = pending_q && !active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
      pending_q <= 1'b0;
    end else begin
      elapsed_q <= (interval == '0 || due) ? '0 : elapsed_q + 16'd1;
      if (due) begin
        pending_q <= 1'b1;
      end else if (build) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Capture selection
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      clear_group[g] = build && (group_q == 4'(g));
    end
  end

  assign clear_global = build && (group_q == GLOBAL_GROUP);

  logic [STREAM_W-1:0] capture;

  always_comb begin
    capture = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int p = 0; p < GROUP_SIZE; p++) begin
        if (g * GROUP_SIZE + p < NUM_SRC) begin
          for (int c = 0; c < CNT_PER_SRC; c++) begin
            if (group_q == 4'(g)) begin
              capture[(p*CNT_PER_SRC+c)*CNT_W+:CNT_W] = src_cnt_q[g*GROUP_SIZE+p][c];
            end
          end
        end
      end
    end
    if (group_q == GLOBAL_GROUP) begin
      for (int k = 0; k < NUM_GLB; k++) begin
        capture[k*CNT_W+:CNT_W] = glb_cnt_q[k];
      end
    end
  end

  // Frame words
  logic [         7:0] frame_words;
  logic [STREAM_W-1:0] stream_q;
  logic [         3:0] head_group_q;
  logic [         7:0] head_words_q;
  logic [        15:0] seq_q;
  logic [        15:0] head_seq_q;
  logic [         7:0] word_idx_q;
  logic                last_word;
  logic                accept;

  always_comb begin
    if (group_q == GLOBAL_GROUP) begin
      frame_words = 8'(GLB_WORDS);
    end else if (group_q == 4'(NUM_GROUPS - 1)) begin
      frame_words = 8'(LAST_WORDS);
    end else begin
      frame_words = 8'(FULL_WORDS);
    end
  end

  assign accept    = active_q && svc_ready_i;
  assign last_word = (word_idx_q == head_words_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q      <= '0;
      active_q     <= 1'b0;
      head_group_q <= '0;
      head_words_q <= '0;
      head_seq_q   <= '0;
      seq_q        <= '0;
      word_idx_q   <= '0;
    end else begin
      if (build) begin
        active_q     <= 1'b1;
        head_group_q <= group_q;
        head_words_q <= frame_words;
        head_seq_q   <= seq_q;
        seq_q        <= seq_q + 16'd1;
        word_idx_q   <= '0;
        if (group_q == GLOBAL_GROUP) begin
          group_q <= '0;
        end else if (group_q == 4'(NUM_GROUPS - 1)) begin
          group_q <= GLOBAL_GROUP;
        end else begin
          group_q <= group_q + 4'd1;
        end
      end else if (accept) begin
        word_idx_q <= word_idx_q + 8'd1;
        if (last_word) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // The stream is payload qualified by active_q and needs no reset
  always_ff @(posedge clk) begin
    if (build) begin
      stream_q <= capture;
    end else if (accept && word_idx_q != '0) begin
      stream_q <= stream_q >> DATA_BITS;
    end
  end

  svc_head_word_t head_word;
  svc_data_word_t data_word;

  always_comb begin
    head_word       = '0;
    head_word.wtype = WT_SVC_HEAD;
    head_word.group = head_group_q;
    head_word.words = head_words_q;
    head_word.seq   = head_seq_q;
    data_word.wtype = WT_SVC_DATA;
    data_word.bits  = stream_q[DATA_BITS-1:0];
  end

  assign svc_valid_o = active_q;
  assign svc_o.word  = (word_idx_q == '0) ? word_t'(head_word) : word_t'(data_word);
  assign svc_o.sof   = (word_idx_q == '0);
  assign svc_o.eof   = last_word;

`ifndef SYNTHESIS
  initial begin
    assert (NUM_SG <= NUM_SG_MAX && NUM_DC <= NUM_DC_MAX && NUM_GROUPS < 15)
    else $fatal(1, "mel_monitor: source counts out of range");
  end

  a_svc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    svc_valid_o && !svc_ready_i |=> svc_valid_o && $stable(
      svc_o
  ));

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q |-> word_idx_q <= head_words_q && head_words_q <= 8'(FULL_WORDS));

  a_build_idle :
  assert property (@(posedge clk) disable iff (!rst_n) build |-> !svc_valid_o);

  a_reject_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {glb_evt_i.reject_taken, glb_evt_i.reject_late, glb_evt_i.reject_unmatched}
  ));

  a_global_index_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_global && 32'(sel_index) >= NUM_GLB |=> glb_value_q == '0);

  a_global_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    build && group_q == GLOBAL_GROUP |=> head_words_q == 8'(GLB_WORDS));

  // A hot discard is the only outcome of its check cycle, and strip groups
  // never report hot events
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_hot_check
    if (s < NUM_DC) begin : g_dc
      a_hot_one_outcome :
      assert property (@(posedge clk) disable iff (!rst_n)
        src_evt_i[s].hot |-> !src_evt_i[s].hot_set && !src_evt_i[s].masked && !src_evt_i[s].late);
    end else begin : g_sg
      a_no_strip_hot :
      assert property (@(posedge clk) disable iff (!rst_n)
        !src_evt_i[s].hot && !src_evt_i[s].hot_set);
    end
  end

  a_trunc_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    trunc_i.valid |-> (trunc_i.src < SRC_W'(NUM_DC))
    || (trunc_i.src >= SRC_W'(NUM_DC_MAX) && trunc_i.src < SRC_W'(NUM_DC_MAX + NUM_SG)));
`endif

endmodule
