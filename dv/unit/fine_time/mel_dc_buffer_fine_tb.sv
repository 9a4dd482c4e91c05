// Unit testbench of the double-column buffer's fine time and region offsets
module mel_dc_buffer_fine_tb
  import mel_pkg::*;
;

  localparam int ClockHalf = 5;
  localparam int SrcId = 9;
  localparam int Dfe = 20;
  localparam int FirstTick = (1 << TSX_W) - 400;
  localparam int EpochShift[2] = '{0, 40000};
  localparam int WindowWidth = (1 << WIN_W) - 1;
  localparam int RoundGap = Dfe + 40;
  localparam int MarkerTimeout = 300;
  localparam longint FineSpan = longint'(1) << (TSX_W + FINE_W);

  typedef struct {
    int    pixel;
    logic  epoch;
    fine_t fine;
    int    age;
    int    tot;
  } hit_plan_t;

  // Reset starts high so that its fall at 1 ns is an edge
  logic rst_n = 1'b1;

  `include "mel_dc_buffer_bench.svh"

  // The readout queue is drained as fast as it fills
  assign rq_pop = rq_valid;

  // Bank model
  int                                 offset_model    [2]   [REGIONS_PER_DC];
  logic      [1:0][PIXELS_PER_DC-1:0] mask_model;
  logic      [1:0]                    fine_en;

  // Expectations
  word_t                              expect_words    [$];
  mask_rsp_t                          expect_rsp      [int];
  hit_plan_t                          next_hit;
  int                                 marker_slot;
  logic                               marker_seen;
  logic      [1:0][         TS_W-1:0] round_base;

  // Run state
  int                                 words_checked;
  int                                 reads_checked;
  int                                 resets;
  int                                 round_slot;

  // Corners reached
  int                                 cov_later;
  int                                 cov_earlier;
  int                                 cov_borrow;
  int                                 cov_carry;
  int                                 cov_plain;
  int                                 cov_late;
  int                                 cov_masked;
  int                                 cov_wrap;
  int                                 cov_extreme_neg;
  int                                 cov_extreme_pos;

  function automatic int tick_of(int c);
    return FirstTick + c;
  endfunction

  function automatic int region_of(int pixel);
    return pixel / REGION_PIXELS;
  endfunction

  // Correction rule in plain integers from the hit's stamp tick, in 1/16
  // ticks. Each round is claimed by one wide broadcast, so every stored hit
  // of the round comes back as a pixel word in acceptance order.
  function automatic void judge(int c, hit_plan_t h);
    int stamp = tick_of(c) - h.age;
    int stamp_page = (stamp % (1 << TSX_W)) >> TS_W;
    int offset = fine_en[h.epoch] ? offset_model[h.epoch][region_of(h.pixel)] : 0;
    longint raw = longint'(stamp) * 16 + longint'(h.fine);
    longint fixed = ((raw - longint'(offset)) % FineSpan + FineSpan) % FineSpan;
    longint corrected_tick = fixed / 16;
    pixel_word_t w = '0;

    if (h.age > Dfe) begin
      cov_late++;
      return;
    end
    if (mask_model[h.epoch][h.pixel]) begin
      cov_masked++;
      return;
    end

    w.wtype     = WT_PIXEL;
    w.src       = SRC_W'(SrcId);
    w.addr      = PIX_ADDR_W'(h.pixel);
    w.epoch_idx = h.epoch;
    w.fine      = fine_t'(fixed % 16);
    w.tot       = TOT_W'(h.tot);
    w.t         = TS_W'(corrected_tick - longint'(round_base[h.epoch]));
    expect_words.push_back(word_t'(w));

    if (!fine_en[h.epoch]) cov_plain++;
    if (offset == -128) cov_extreme_neg++;
    if (offset == 127 && h.fine == 0) cov_extreme_pos++;
    if (fine_en[h.epoch] && int'(corrected_tick % (1 << TSX_W)) != stamp % (1 << TSX_W)) begin
      if (offset < 0) cov_later++;
      else cov_earlier++;
      if (offset > 0 && int'(h.fine) < (offset % 16)) cov_borrow++;
      if (offset < 0 && int'(h.fine) + ((-offset) % 16) >= 16) cov_carry++;
      if ((corrected_tick >> TS_W) != longint'(stamp_page)) cov_wrap++;
    end
  endfunction

  // Bus request of cycle c into the model, after the hit of c was judged
  function automatic void note_bus(int c);
    mask_req_t q = mask_req;
    mask_rsp_t r = '0;
    if (!q.valid || q.src != SRC_W'(SrcId) || q.hot) return;
    if (q.write) begin
      if (q.offset) offset_model[q.bank][q.waddr] = int'(offset_t'(q.data[OFFSET_W-1:0]));
      else mask_model[q.bank][int'(q.waddr)*MASK_WORD_W+:MASK_WORD_W] = q.data;
      return;
    end
    r.valid = 1'b1;
    if (q.offset) r.data = MASK_WORD_W'(offset_model[q.bank][q.waddr] & 'hFF);
    else r.data = mask_model[q.bank][int'(q.waddr)*MASK_WORD_W+:MASK_WORD_W];
    expect_rsp[c+2] = r;
  endfunction

  function automatic void check_word();
    if (!(rq_valid && rq_pop)) return;
    if (rq_word.marker) begin
      if (marker_seen || int'(rq_word.slot) != marker_slot) fail("unexpected marker");
      if (expect_words.size() != 0) begin
        fail($sformatf("marker with %0d words still expected", expect_words.size()));
        expect_words.delete();
      end
      marker_seen = 1'b1;
    end else if (expect_words.size() == 0) begin
      fail($sformatf("unexpected word %h", rq_word.word));
    end else begin
      word_t w = expect_words.pop_front();
      if (rq_word.word !== w) fail($sformatf("word %h, expected %h", rq_word.word, w));
      words_checked++;
    end
  endfunction

  // Drives of the next cycle, set by the tasks and applied by step
  logic      drive_valid;
  col_hit_t  drive_hit;
  mask_req_t drive_req;
  bcast_t    drive_bcast;
  release_t  drive_rel;
  horizon_t  drive_horizon;

  function automatic void clear_drives();
    drive_valid = 1'b0;
    drive_req   = '0;
    drive_bcast = '0;
    drive_rel   = '0;
  endfunction

  function automatic void clear_bank_model();
    foreach (offset_model[b, r]) offset_model[b][r] = 0;
    mask_model = '0;
  endfunction

  // One cycle: apply the drives, sample and check at its end, and start the
  // next cycle from the defaults
  task automatic step();
    mask_rsp_t  r;
    time_info_t t = '0;
    src_cfg_t   g = '0;
    t.now = TSX_W'(tick_of(cycle) + 1);
    t.ts = {TS_W'(tick_of(cycle) + 1 + EpochShift[1]), TS_W'(tick_of(cycle) + 1)};
    t.live = 2'b11;
    g.live = 2'b11;
    g.dfe = {DFE_W'(Dfe), DFE_W'(Dfe)};
    g.fine_en = fine_en;
    col_valid <= drive_valid;
    col_hit   <= drive_hit;
    mask_req  <= drive_req;
    bcast     <= drive_bcast;
    rel       <= drive_rel;
    horizon   <= drive_horizon;
    time_info <= t;
    src_cfg   <= g;
    @(posedge clk);
    if (rst_n) begin
      r = expect_rsp.exists(cycle) ? expect_rsp[cycle] : '0;
      if (mask_rsp !== r) begin
        fail($sformatf(
             "response %0b/%h, expected %0b/%h", mask_rsp.valid, mask_rsp.data, r.valid, r.data));
      end
      if (r.valid) reads_checked++;
      expect_rsp.delete(cycle);
      if (col_valid && col_ready) judge(cycle, next_hit);
      else if (col_valid) fail("hit driven while the column was not ready");
      note_bus(cycle);
      check_word();
    end
    cycle++;
    clear_drives();
  endtask

  // A hit goes out only when the column is certain to take it. The column is
  // ready in every cycle after reset except the one after an acceptance.
  task automatic send_hit(hit_plan_t h, int spacing = 0);
    col_hit_t d;
    while (!(rst_n && !(col_valid && col_ready))) step();
    d.addr = PIX_ADDR_W'(h.pixel);
    d.epoch_idx = h.epoch;
    d.t = TS_W'(tick_of(cycle) - h.age + EpochShift[h.epoch]);
    d.fine = h.fine;
    d.tot = TOT_W'(h.tot);
    next_hit = h;
    drive_valid = 1'b1;
    drive_hit = d;
    step();
    repeat (spacing) step();
  endtask

  // Every drive is one assignment of the whole struct, so that it
  // overrides the default of the cycle.
  task automatic put_bus(logic write, logic offset, logic bank, int word, int data,
                         int src = SrcId);
    mask_req_t q;
    q.valid = 1'b1;
    q.write = write;
    q.src = SRC_W'(src);
    q.hot = 1'b0;
    q.offset = offset;
    q.bank = bank;
    q.waddr = MASK_WADDR_W'(word);
    q.data = MASK_WORD_W'(data);
    drive_req = q;
  endtask

  task automatic bus(logic write, logic offset, logic bank, int word, int data, int src = SrcId);
    put_bus(write, offset, bank, word, data, src);
    step();
  endtask

  // The released index takes a copy of the other bank's offsets and masks
  task automatic release_bank(logic idx);
    release_t r;
    r.valid = 1'b1;
    r.idx = idx;
    drive_rel = r;
    step();
    offset_model[idx] = offset_model[!idx];
    mask_model[idx]   = mask_model[!idx];
  endtask

  task automatic read_all_offsets();
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < REGIONS_PER_DC; r++) bus(1'b0, 1'b1, 1'(b), r, 0);
    end
    repeat (3) step();
  endtask

  // Open a round: the horizon moves past the last round and the window
  // starts just before the oldest stamp that this round can carry
  task automatic open_round(output int start);
    horizon_t z;
    repeat (RoundGap) step();
    start = tick_of(cycle) - Dfe - OFF_MARGIN - 8;
    z.valid = 2'b11;
    z.time_x = {TSX_W'(start), TSX_W'(start)};
    drive_horizon = z;
    round_base[0] = TS_W'($urandom());
    round_base[1] = TS_W'($urandom());
    step();
  endtask

  task automatic close_round(int start);
    int waited = 0;
    bcast_t b;
    repeat (6) step();

    // A vector with no match and no loss closes with no marker
    marker_slot = round_slot;
    marker_seen = (expect_words.size() == 0);
    b.valid = 1'b1;
    b.slot = SLOT_W'(round_slot);
    for (int e = 0; e < 2; e++) begin
      b.win[e].claim = 1'b1;
      b.win[e].start = TSX_W'(start);
      b.win[e].width = WIN_W'(WindowWidth);
      b.win[e].base  = round_base[e];
    end
    drive_bcast = b;
    step();
    if (marker_seen) repeat (MarkerTimeout / 4) step();
    while (!marker_seen && waited < MarkerTimeout) begin
      step();
      waited++;
    end
    if (!marker_seen) begin
      fail("no marker for the round");
      expect_words.delete();
    end
    round_slot = (round_slot + 1) % NUM_SLOTS;
  endtask

  function automatic hit_plan_t make_hit(int pixel, logic epoch, int fine, int age);
    hit_plan_t h;
    h.pixel = pixel;
    h.epoch = epoch;
    h.fine  = fine_t'(fine);
    h.age   = age;
    h.tot   = $urandom_range(0, 255);
    return h;
  endfunction

  // Directed cases
  localparam int EdgeCount = 5;
  localparam int EdgeOffset[EdgeCount] = '{-128, -1, 0, 1, 127};

  task automatic run_directed();
    int start;

    // Reset values, then the edge offsets in regions 0 to 4 of both banks
    read_all_offsets();
    for (int i = 0; i < EdgeCount; i++) begin
      bus(1'b1, 1'b1, 1'b0, i, 'hA500 | (EdgeOffset[i] & 'hFF));
      bus(1'b1, 1'b1, 1'b1, i, EdgeOffset[EdgeCount-1-i] & 'hFF);
    end

    // Requests that must leave the offsets alone: another source and a mask
    // write to the same word
    bus(1'b1, 1'b1, 1'b0, 0, 'h33, SrcId + 1);
    bus(1'b1, 1'b0, 1'b1, 3, 'hFFFF);
    bus(1'b0, 1'b0, 1'b1, 3, 0);
    read_all_offsets();

    // Stamps on both sides of the wrap of the internal timeline, corrected
    // across it by -128 in bank 0 and +127 in bank 1
    fine_en = 2'b11;
    open_round(start);
    while (tick_of(cycle) < (1 << TSX_W) - 6) step();
    for (int i = 0; i < 6; i++) send_hit(make_hit(i, 1'(i % 2), 0, i % 3));
    close_round(start);

    // Every edge offset with fine codes 0 and 15, at ages 0 and D_fe, with
    // the correction on, off, and on for epoch 0 only
    for (int mode = 0; mode < 3; mode++) begin
      fine_en = (mode == 0) ? 2'b11 : (mode == 1) ? 2'b00 : 2'b01;
      for (int i = 0; i < EdgeCount; i++) begin
        open_round(start);
        for (int e = 0; e < 2; e++) begin
          for (int f = 0; f < 2; f++) begin
            send_hit(make_hit(i * REGION_PIXELS + 5 * f + e, 1'(e), f * 15, 0));
            send_hit(make_hit(i * REGION_PIXELS + 7 + e, 1'(e), f * 15, Dfe));
          end
        end
        send_hit(make_hit(i * REGION_PIXELS + 9, 1'b0, 3, Dfe + 1));
        send_hit(make_hit(3 * REGION_PIXELS + 2, 1'b1, 15, 1));
        send_hit(make_hit(3 * REGION_PIXELS + 2, 1'b0, 15, 1));
        close_round(start);
      end
    end

    // An offset written in the cycle of an acceptance misses that hit, and
    // one written the cycle before reaches it
    fine_en = 2'b11;
    open_round(start);
    send_hit(make_hit(5 * REGION_PIXELS, 1'b0, 8, 2), 1);
    put_bus(1'b1, 1'b1, 1'b0, 5, 'h40);
    send_hit(make_hit(5 * REGION_PIXELS + 1, 1'b0, 8, 2), 0);
    bus(1'b1, 1'b1, 1'b0, 5, 'h80);
    send_hit(make_hit(5 * REGION_PIXELS + 2, 1'b0, 8, 2), 0);
    close_round(start);

    // Release copies the active bank into the shadow, with the masks
    release_bank(1'b1);
    read_all_offsets();
    bus(1'b0, 1'b0, 1'b1, 3, 0);
    repeat (3) step();
  endtask

  // Reset in mid-traffic clears both banks, and the first cycle after it
  // already takes a read
  task automatic reset_block();
    rst_n <= 1'b0;
    repeat (3) step();
    clear_bank_model();
    expect_words.delete();
    expect_rsp.delete();
    rst_n <= 1'b1;
    bus(1'b0, 1'b1, 1'($urandom()), $urandom_range(0, 15), 0);
    resets++;
  endtask

  // Random rounds, with bus traffic beside the hits
  task automatic run_random();
    int start;
    while (cycle < run_cycles) begin
      int   hits = $urandom_range(1, 12);
      logic reset_round = ($urandom_range(0, 39) == 0);
      fine_en = 2'($urandom());
      open_round(start);
      for (int i = 0; i < hits && !(reset_round && i == hits / 2); i++) begin
        int pixel = $urandom_range(0, PIXELS_PER_DC - 1);
        int age = ($urandom_range(
            0, 9
        ) == 0) ? Dfe + $urandom_range(
            1, 3
        ) : (($urandom_range(
            0, 3
        ) == 0) ? $urandom_range(
            0, 1
        ) * Dfe : $urandom_range(
            0, Dfe
        ));
        if ($urandom_range(0, 2) == 0) begin
          int value = ($urandom_range(
              0, 3
          ) == 0) ? EdgeOffset[$urandom_range(
              0, EdgeCount-1
          )] : $urandom_range(
              0, 255
          );
          logic offset = ($urandom_range(0, 9) != 0);
          put_bus(($urandom_range(0, 2) != 0), offset, 1'($urandom()), $urandom_range(0, 15),
                  offset ? (value & 'hFF) : (1 << $urandom_range(0, 15)), ($urandom_range(0, 7
                  ) == 0) ? SrcId + 1 : SrcId);
        end
        send_hit(make_hit(pixel, 1'($urandom()), $urandom_range(0, 15), age), $urandom_range(0, 2));
      end
      if (reset_round) begin
        repeat ($urandom_range(0, 3)) step();
        reset_block();
        continue;
      end
      close_round(start);
      if ($urandom_range(0, 19) == 0) release_bank(1'($urandom()));
      if ($urandom_range(0, 9) == 0) read_all_offsets();
    end
  endtask

  initial begin
    read_settings();
    void'($urandom(seed));
    $display("mel_dc_buffer_fine_tb test %s seed %0d", test_name, seed);

    // A falling edge gives the asynchronous reset an event to act on
    #1 rst_n = 1'b0;
    errors = 0;
    resets = 0;
    round_slot = 0;
    cycle = -3;
    marker_seen = 1'b0;
    fine_en = 2'b00;
    clear_bank_model();
    clear_drives();
    drive_hit = '0;
    drive_horizon = '0;
    hot_tick = '0;
    time_info = '0;
    src_cfg = '0;

    repeat (3) step();
    // The first cycle after reset already takes a read
    rst_n <= 1'b1;
    bus(1'b0, 1'b1, 1'b0, 0, 0);

    if (test_name == "directed") begin
      run_directed();
    end else if (test_name == "random") begin
      run_random();
    end else begin
      $display("RESULT FAIL unknown test %s", test_name);
      $finish;
    end
    repeat (4) step();

    if (expect_words.size() != 0) fail("words never came");
    if (expect_rsp.size() != 0) fail("responses never came");
    require("words", words_checked);
    require("readbacks", reads_checked);
    require("corrected_later", cov_later);
    require("corrected_earlier", cov_earlier);
    require("fine_borrow", cov_borrow);
    require("fine_carry", cov_carry);
    require("fine_en_clear", cov_plain);
    require("late", cov_late);
    require("masked", cov_masked);
    require("offset_minus_128", cov_extreme_neg);
    require("offset_127_fine_0", cov_extreme_pos);
    if (test_name == "directed") begin
      require("wrap", cov_wrap);
    end else begin
      require("resets", resets);
      $display("COVER wrap %0d", cov_wrap);
    end

    finish_run();
  end

endmodule
