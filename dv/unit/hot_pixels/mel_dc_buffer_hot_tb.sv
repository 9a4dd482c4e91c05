// Unit testbench of the double-column buffer's hot-pixel input stage
//
// The reference judges every hit from the rate rule in port cycles: its
// acceptance cycle places it in an interval, a software clear on the mask bus
// in cycle m acts on hits accepted from m + 1 on, and a hot set by a hit
// accepted in a survives a clear in m when a + 2 >= m + 1. A hit accepted in
// a is live when its index is live in the tick on the time bus in a (driven
// in a - 1, index 0 only after reset) and in a + 2.
module mel_dc_buffer_hot_tb
  import mel_pkg::*;
;

  localparam int ClockHalf = 5;
  localparam int SrcId = 5;
  localparam int Dfe = 12;
  localparam int Ring = 16;
  localparam int FocusCount = 6;
  localparam int Focus[FocusCount] = '{3, 4, 19, 200, 201, 255};
  localparam int StartCutHits[6] = '{6, 8, 10, 13, 15, 17};

  typedef struct {
    int   pixel;
    logic epoch;
    int   age;
  } hit_plan_t;

  typedef struct {
    int cycle;
    int interval;
  } counted_t;

  typedef struct {
    int cycle;
    logic clear;
    logic [HOT_LIMIT_W-1:0] limit;
  } boundary_t;

  logic rst_n = 1'b0;

  `include "mel_dc_buffer_bench.svh"

  // Readout queue never popped
  assign rq_pop = 1'b0;

  // Plans by port cycle
  hit_plan_t                                      plan_hit           [int];
  logic      [            1:0]                    plan_live          [int];
  logic                                           plan_clear         [int];
  logic      [HOT_LIMIT_W-1:0]                    plan_limit         [int];
  mask_req_t                                      plan_bus           [int];
  release_t                                       plan_rel           [int];
  int                                             plan_reset         [int];

  // Reference state
  boundary_t                                      boundaries         [            $];
  counted_t                                       counted            [PIXELS_PER_DC] [$];
  int                                             sets               [PIXELS_PER_DC] [$];
  int                                             clears             [PIXELS_PER_DC] [$];
  logic      [            1:0][PIXELS_PER_DC-1:0] mask_seen          [         Ring];
  logic      [            1:0][PIXELS_PER_DC-1:0] mask_now;
  logic      [            1:0]                    live_at            [         Ring];
  logic      [            1:0]                    bus_live_at        [         Ring];
  release_t                                       rel_at             [         Ring];
  hit_plan_t                                      accepted           [int];
  src_evt_t                                       expect_evt         [int];
  logic                                           expect_write       [int];
  mask_rsp_t                                      expect_rsp         [int];

  // Run state
  int                                             last_hit;
  int                                             next_boundary;
  int                                             period;
  int                                             last_mask_write;
  int                                             last_release;
  int                                             quiet_until;
  logic      [HOT_LIMIT_W-1:0]                    drive_limit;
  logic      [            1:0]                    live;
  int                                             in_reset;

  // Coverage of the rule's corners
  int                                             cov_hot_set;
  int                                             cov_hot_discard;
  int                                             cov_set_limit15;
  int                                             cov_saturate;
  int                                             cov_boundary_race;
  int                                             cov_soft_race;
  int                                             cov_set_clear_same;
  int                                             cov_squash;
  int                                             cov_start_cut;
  int                                             cov_limit0_hot;
  int                                             cov_hot_read_one;
  int                                             cov_hot_offset;
  int                                             cov_masked;
  int                                             cov_late;
  int                                             seen_hot_set;
  int                                             seen_hot;
  int                                             checkpoint;
  logic                                           overflow_due;

  // Interval and limit of an acceptance cycle
  function automatic int interval_of(int a);
    int idx = -1;
    foreach (boundaries[i]) if (boundaries[i].cycle <= a) idx = i;
    return idx;
  endfunction

  function automatic bit erased(int p, int from, int to);
    foreach (clears[p][i]) if (clears[p][i] >= from && clears[p][i] <= to) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit hot_seen(int p, int a);
    foreach (sets[p][i]) begin
      if (sets[p][i] < a && !erased(p, sets[p][i] + 2, a - 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit hot_read(int p, int m);
    foreach (sets[p][i]) begin
      if (sets[p][i] <= m - 2 && !erased(p, sets[p][i] + 2, m - 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int count_seen(int p, int a, int interval);
    int n = 0;
    foreach (counted[p][i]) begin
      if (counted[p][i].cycle < a && counted[p][i].interval == interval && !erased(
              p, counted[p][i].cycle, a - 1
          )) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic void model_reset();
    boundaries.delete();
    for (int p = 0; p < PIXELS_PER_DC; p++) begin
      counted[p].delete();
      sets[p].delete();
      clears[p].delete();
    end
    mask_now = '0;
    for (int i = 0; i < Ring; i++) mask_seen[i] = '0;
    accepted.delete();
  endfunction

  // Judge the hit accepted in a, with live and release of a + 2 known
  function automatic void judge(int a);
    hit_plan_t h = accepted[a];
    src_evt_t e = '0;
    int p = h.pixel;
    int interval = interval_of(a);
    logic [HOT_LIMIT_W-1:0] limit = boundaries[interval].limit;
    logic [1:0] live0 = bus_live_at[a%Ring];
    logic [1:0] live2 = live_at[(a+2)%Ring];
    release_t rel2 = rel_at[(a+2)%Ring];
    bit pass = 1'b0;
    if (!live0[h.epoch]) begin
      e.no_epoch = 1'b1;
      if (live2[h.epoch]) cov_start_cut++;
    end else if (!live2[h.epoch]) begin
      e.no_epoch = 1'b1;
    end else if (mask_seen[a%Ring][h.epoch][p]) begin
      e.masked = 1'b1;
      cov_masked++;
    end else if (hot_seen(p, a)) begin
      e.hot = 1'b1;
      cov_hot_discard++;
      if (limit == 0) cov_limit0_hot++;
    end else if (h.age > Dfe) begin
      e.late = 1'b1;
      cov_late++;
    end else if (rel2.valid && rel2.idx == h.epoch) begin
      e.no_epoch = 1'b1;
      if (limit != 0) cov_squash++;
    end else begin
      pass = 1'b1;
    end

    if (pass && limit != 0) begin
      int prior = count_seen(p, a, interval);
      counted[p].push_back('{cycle: a, interval: interval});
      if (prior == 15) cov_saturate++;
      if (prior + 1 > int'(limit)) begin
        e.hot_set = 1'b1;
        sets[p].push_back(a);
        cov_hot_set++;
        if (limit == 15) cov_set_limit15++;
        foreach (clears[p][i]) if (clears[p][i] == a + 1) cov_set_clear_same++;
      end
      foreach (boundaries[i]) begin
        if (boundaries[i].cycle == a + 1 || boundaries[i].cycle == a + 2) cov_boundary_race++;
      end
      foreach (clears[p][i]) begin
        if (clears[p][i] >= a - 1 && clears[p][i] <= a + 1) cov_soft_race++;
      end
    end
    expect_evt[a+3]   = e;
    expect_write[a+3] = pass;
    accepted.delete(a);
  endfunction

  // Planning helpers
  function automatic void plan_hit_at(int c, int p, logic epoch, int age);
    plan_hit[c] = '{pixel: p, epoch: epoch, age: age};
  endfunction

  function automatic void plan_restart(int c, logic [HOT_LIMIT_W-1:0] limit);
    plan_clear[c] = 1'b1;
    plan_limit[c] = limit;
  endfunction

  function automatic mask_req_t bus_req(int write, int hot, int src, int bank, int word, int data);
    mask_req_t r = '0;
    r.valid = 1'b1;
    r.write = write[0];
    r.hot   = hot[0];
    r.src   = SRC_W'(src);
    r.bank  = bank[0];
    r.waddr = MASK_WADDR_W'(word);
    r.data  = MASK_WORD_W'(data);
    return r;
  endfunction

  function automatic int pick_pixel();
    if ($urandom_range(19) == 0) return $urandom_range(PIXELS_PER_DC - 1);
    return Focus[$urandom_range(FocusCount-1)];
  endfunction

  function automatic logic [HOT_LIMIT_W-1:0] pick_limit();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1, 2: return 4'd15;
      default: return HOT_LIMIT_W'($urandom_range(1, 4));
    endcase
  endfunction

  // Random stimulus for cycle c
  function automatic void plan_random(int c);
    if (c < quiet_until) return;
    if (c - last_hit >= 2 && !plan_hit.exists(c - 1) && $urandom_range(9) < 6) begin
      int age = ($urandom_range(9) == 0) ? $urandom_range(Dfe + 1, Dfe + 5) : $urandom_range(Dfe);
      plan_hit_at(c, pick_pixel(), 1'($urandom_range(1)), age);
      last_hit = c;
    end
    if (c >= next_boundary) begin
      if ($urandom_range(3) == 0) begin
        drive_limit = pick_limit();
        period = (drive_limit == 15) ? $urandom_range(200, 700) : $urandom_range(6, 90);
      end
      plan_restart(c, drive_limit);
      next_boundary = c + period;
    end
    if (!plan_bus.exists(c) && $urandom_range(99) < 16) begin
      int p = pick_pixel();
      int kind = $urandom_range(10);
      int word = p / MASK_WORD_W;
      if (kind < 4) begin
        plan_bus[c] = bus_req(
            1,
            1,
            SrcId,
            $urandom_range(
                1
            ),
            word,
            (($urandom_range(
                1
            ) != 0) ? (1 << (p % MASK_WORD_W)) : $urandom_range(
                'hffff))
        );
      end else if (kind < 6) begin
        plan_bus[c] = bus_req(0, 1, SrcId, $urandom_range(1), word, 0);
      end else if (kind == 6 && c - last_release > 6 && $urandom_range(3) == 0) begin
        plan_bus[c] = bus_req(
            1,
            0,
            SrcId,
            $urandom_range(
                1
            ),
            word,
            (1 << (Focus[$urandom_range(
                FocusCount-1)] % MASK_WORD_W))
        );
        last_mask_write = c;
      end else if (kind == 7) begin
        plan_bus[c] = bus_req(0, 0, SrcId, $urandom_range(1), word, 0);
      end else if (kind == 8) begin
        plan_bus[c] = bus_req(1, $urandom_range(1), SrcId + 1, 0, word, 'hffff);
      end else if (kind == 9) begin
        plan_bus[c] = bus_req(0, 1, SrcId + 1, 0, word, 0);
      end else begin
        // Hot and offset flags together address no bank
        plan_bus[c] = bus_req($urandom_range(1), 1, SrcId, $urandom_range(1), word, 'hffff);
        plan_bus[c].offset = 1'b1;
        cov_hot_offset++;
      end
    end
    if (c - last_mask_write > 6 && $urandom_range(199) == 0) begin
      plan_rel[c]  = '{valid: 1'b1, idx: 1'($urandom_range(1))};
      last_release = c;
    end
    if ($urandom_range(299) == 0) live[$urandom_range(1)] ^= 1'b1;
    if ($urandom_range(99) == 0) live = 2'b11;
  endfunction

  // Directed stimulus
  // Index 1 turning live around its hits, below and above the limit, then
  // the boundary and restart sweeps at limits 1 and 15, then a clear in the
  // cycle of a set and a reset in mid-interval.
  function automatic void plan_directed();
    int c = 20;
    int p = 19;

    // The bus shows index 1 from cycles 9 and 17, and hits accepted up to
    // three cycles before that are no-epoch discards
    plan_live[1]  = 2'b01;
    plan_live[8]  = 2'b11;
    plan_live[13] = 2'b01;
    plan_live[16] = 2'b11;
    foreach (StartCutHits[i]) plan_hit_at(StartCutHits[i], 3 + i % 2, 1'b1, 0);

    plan_restart(c, 4'd3);
    c += 4;
    for (int i = 0; i < 5; i++) begin
      plan_hit_at(c, p, 1'b0, 0);
      c += 3;
    end
    plan_bus[c] = bus_req(0, 1, SrcId, 0, p / MASK_WORD_W, 0);
    c += 4;
    plan_bus[c] = bus_req(1, 1, SrcId, 0, p / MASK_WORD_W, 'hffff);
    c += 10;
    checkpoint = c;

    for (int j = 0; j < 2; j++) begin
      logic [HOT_LIMIT_W-1:0] limit = (j == 0) ? 4'd1 : 4'd15;
      for (int k = -4; k <= 3; k++) begin
        for (int kind = 0; kind < 4; kind++) begin
          int b;
          logic [HOT_LIMIT_W-1:0] first = (kind == 2) ? 4'd0 : limit;
          logic [HOT_LIMIT_W-1:0] next;
          case (kind)
            0, 2: next = limit;
            1: next = (limit == 1) ? 4'd15 : 4'd1;
            default: next = 4'd0;
          endcase
          plan_restart(c, first);
          c += 3;
          for (int i = 0; i < int'(limit) - 1; i++) begin
            plan_hit_at(c, p, 1'b1, 1);
            c += 2;
          end
          c += 6;
          b = c + 8;
          // A boundary, or a restart to the other limit, from limit 0 or to
          // limit 0
          plan_restart(b - 1, next);
          plan_hit_at(b + k, p, 1'b0, 0);
          plan_hit_at(b + k + 2, p, 1'b0, 0);
          plan_hit_at(b + k + 4, p, 1'b0, 0);
          c = b + 10;
          plan_bus[c] = bus_req(0, 1, SrcId, 0, p / MASK_WORD_W, 0);
          plan_bus[c+1] = bus_req(1, 1, SrcId, 0, p / MASK_WORD_W, 'hffff);
          c += 6;
        end
      end
    end

    // Clear swept around a set at limit 1
    for (int k = -3; k <= 3; k++) begin
      plan_restart(c, 4'd1);
      c += 3;
      plan_hit_at(c, p, 1'b0, 0);
      plan_hit_at(c + 2, p, 1'b0, 0);
      plan_bus[c+3+k] = bus_req(1, 1, SrcId, 0, p / MASK_WORD_W, 1 << (p % MASK_WORD_W));
      plan_hit_at(c + 7, p, 1'b0, 0);
      plan_bus[c+10] = bus_req(0, 1, SrcId, 0, p / MASK_WORD_W, 0);
      plan_bus[c+12] = bus_req(1, 1, SrcId, 0, p / MASK_WORD_W, 'hffff);
      c += 20;
    end

    // Hot pixel, then reset in mid-interval and an access right after
    plan_restart(c, 4'd1);
    c += 3;
    plan_hit_at(c, p, 1'b0, 0);
    plan_hit_at(c + 2, p, 1'b0, 0);
    plan_hit_at(c + 4, 4, 1'b0, 0);
    c += 12;
    plan_reset[c] = 3;
    c += 3;
    plan_bus[c] = bus_req(0, 1, SrcId, 0, p / MASK_WORD_W, 0);
    plan_hit_at(c + 1, p, 1'b0, 0);
    plan_restart(c + 2, 4'd1);
    plan_hit_at(c + 4, p, 1'b0, 0);
    plan_hit_at(c + 6, p, 1'b0, 0);
    plan_hit_at(c + 8, p, 1'b0, 0);
    plan_bus[c+12] = bus_req(0, 1, SrcId, 0, p / MASK_WORD_W, 0);
    run_cycles = c + 40;
  endfunction

  // Drive the inputs of cycle c
  task automatic drive(int c);
    hit_plan_t h;
    col_valid <= plan_hit.exists(c);
    col_hit   <= '0;
    if (plan_hit.exists(c)) begin
      h = plan_hit[c];
      col_hit.addr      <= PIX_ADDR_W'(h.pixel);
      col_hit.epoch_idx <= h.epoch;
      col_hit.t         <= TS_W'(c - h.age);
      col_hit.tot       <= TOT_W'(c);
    end
    if (plan_clear.exists(c)) drive_limit = plan_limit[c];
    hot_tick.clear <= plan_clear.exists(c);
    hot_tick.limit <= drive_limit;
    mask_req       <= plan_bus.exists(c) ? plan_bus[c] : '0;
    rel            <= plan_rel.exists(c) ? plan_rel[c] : '0;
    time_info      <= '0;
    time_info.now  <= TSX_W'(c + 1);
    time_info.ts   <= {TS_W'(c + 1), TS_W'(c + 1)};
    time_info.live <= live;
    src_cfg.live   <= live;
    src_cfg.dfe    <= {DFE_W'(Dfe), DFE_W'(Dfe)};
  endtask

  // Reference of the inputs of cycle c
  function automatic void note_inputs(int c);
    release_t r = plan_rel.exists(c) ? plan_rel[c] : '0;
    live_at[c%Ring] = live;
    bus_live_at[(c+1)%Ring] = (in_reset > 0) ? 2'b01 : live;
    rel_at[c%Ring]  = r;
    if (plan_clear.exists(c - 1)) begin
      boundaries.push_back('{cycle: c, clear: 1'b1, limit: plan_limit[c-1]});
    end
    // Mask state seen by a hit accepted in c: writes on the bus up to c - 1
    // and the release copy of c
    if (plan_bus.exists(c - 1)) begin
      mask_req_t q = plan_bus[c-1];
      if (q.write && !q.hot && !q.offset && q.src == SRC_W'(SrcId)) begin
        mask_now[q.bank][q.waddr*MASK_WORD_W+:MASK_WORD_W] = q.data;
      end
    end
    if (r.valid) mask_now[r.idx] = mask_now[!r.idx];
    mask_seen[c%Ring] = mask_now;
    if (plan_bus.exists(c)) begin
      mask_req_t q = plan_bus[c];
      if (q.write && q.hot && !q.offset && q.src == SRC_W'(SrcId)) begin
        for (int b = 0; b < MASK_WORD_W; b++) begin
          if (q.data[b]) begin
            int p = int'(q.waddr) * MASK_WORD_W + b;
            clears[p].push_back(c);
          end
        end
      end
    end
  endfunction

  function automatic void expect_bus(int m);
    mask_req_t q;
    mask_rsp_t r = '0;
    if (!plan_bus.exists(m)) return;
    q = plan_bus[m];
    if (q.write || q.offset || q.src != SRC_W'(SrcId)) return;
    r.valid = 1'b1;
    for (int b = 0; b < MASK_WORD_W; b++) begin
      if (q.hot) begin
        r.data[b] = hot_read(int'(q.waddr) * MASK_WORD_W + b, m);
      end else begin
        r.data[b] = mask_seen[m%Ring][q.bank][int'(q.waddr)*MASK_WORD_W+b];
      end
    end
    if (q.hot && r.data != '0) cov_hot_read_one++;
    expect_rsp[m+2] = r;
  endfunction

  function automatic void check_outputs(int c);
    src_evt_t e = expect_evt.exists(c) ? expect_evt[c] : '0;
    logic w = expect_write.exists(c) ? expect_write[c] : 1'b0;
    mask_rsp_t r = expect_rsp.exists(c) ? expect_rsp[c] : '0;
    if (evt.masked !== e.masked || evt.late !== e.late || evt.no_epoch !== e.no_epoch ||
        evt.hot !== e.hot || evt.hot_set !== e.hot_set) begin
      fail($sformatf(
           "events m%0b l%0b n%0b h%0b s%0b, expected m%0b l%0b n%0b h%0b s%0b",
           evt.masked,
           evt.late,
           evt.no_epoch,
           evt.hot,
           evt.hot_set,
           e.masked,
           e.late,
           e.no_epoch,
           e.hot,
           e.hot_set
           ));
    end
    // A core write is stored in its own cycle or reported as overflow in the
    // next one.
    if (!w && evt.accepted !== 1'b0) fail("stored without a passed hit");
    if (evt.overflow !== overflow_due) begin
      fail($sformatf("overflow %0b, expected %0b", evt.overflow, overflow_due));
    end
    overflow_due = w && !evt.accepted;
    if (mask_rsp !== r) begin
      fail($sformatf(
           "response %0b/%h, expected %0b/%h", mask_rsp.valid, mask_rsp.data, r.valid, r.data));
    end
    seen_hot_set += int'(evt.hot_set);
    seen_hot += int'(evt.hot);
    expect_evt.delete(c);
    expect_write.delete(c);
    expect_rsp.delete(c);
  endfunction

  initial begin
    read_settings();
    void'($urandom(seed));
    errors = 0;
    last_hit = -10;
    next_boundary = 10;
    period = 40;
    last_mask_write = -100;
    last_release = -100;
    quiet_until = 0;
    drive_limit = '0;
    live = 2'b11;
    bcast = '0;
    horizon = '0;
    in_reset = 0;
    checkpoint = -1;
    overflow_due = 1'b0;
    model_reset();
    boundaries.push_back('{cycle: 0, clear: 1'b0, limit: '0});
    bus_live_at[0] = 2'b01;
    bus_live_at[1] = live;
    if (test_name == "directed") plan_directed();
    else if (test_name != "random") begin
      $display("RESULT FAIL unknown test %s", test_name);
      $finish;
    end

    // Reset until cycle 0 starts
    cycle = -3;
    drive(cycle);
    repeat (3) begin
      @(posedge clk);
      cycle++;
      drive(cycle);
    end
    rst_n <= 1'b1;

    while (cycle < run_cycles) begin
      @(posedge clk);
      // End of cycle `cycle`: sample, judge, then drive the next cycle
      if (in_reset == 0) begin
        if (col_valid && col_ready) accepted[cycle] = plan_hit[cycle];
        else if (col_valid) fail("hit planned while the column was not ready");
        if (accepted.exists(cycle - 2)) judge(cycle - 2);
        expect_bus(cycle);
        check_outputs(cycle);
      end

      // Limit 3 and five hits in one interval: the fourth sets the pixel hot
      // and the fifth is a hot discard.
      if (test_name == "directed" && cycle == checkpoint &&
          (seen_hot_set != 1 || seen_hot != 1)) begin
        fail($sformatf(
             "%0d hot sets and %0d hot discards at limit 3, expected one of each",
             seen_hot_set,
             seen_hot
             ));
      end
      cycle++;
      if (test_name == "random") plan_random(cycle);
      if (test_name == "random" && cycle == run_cycles / 2) begin
        plan_reset[cycle] = 3;
        quiet_until = cycle + 8;
      end
      if (in_reset > 0) begin
        in_reset--;
        if (in_reset == 0) begin
          rst_n <= 1'b1;
          model_reset();
          expect_evt.delete();
          expect_write.delete();
          expect_rsp.delete();
          overflow_due = 1'b0;
          boundaries.push_back('{cycle: cycle, clear: 1'b0, limit: '0});
          drive_limit = '0;
          last_hit = cycle;
        end
      end else if (plan_reset.exists(cycle)) begin
        in_reset = plan_reset[cycle];
        rst_n <= 1'b0;
        plan_hit.delete(cycle);
      end
      if (in_reset > 0) begin
        plan_hit.delete(cycle);
        plan_bus.delete(cycle);
        plan_clear.delete(cycle);
      end
      if (plan_live.exists(cycle)) live = plan_live[cycle];
      note_inputs(cycle);
      drive(cycle);
    end

    if (test_name == "random") begin
      require("hot set", cov_hot_set);
      require("hot discard", cov_hot_discard);
      require("set at limit 15", cov_set_limit15);
      require("count at 15", cov_saturate);
      require("boundary race", cov_boundary_race);
      require("soft clear race", cov_soft_race);
      $display("COVER set and clear in one cycle %0d", cov_set_clear_same);
      require("squashed count", cov_squash);
      require("no epoch at acceptance, live at check", cov_start_cut);
      require("hot at limit 0", cov_limit0_hot);
      require("hot read", cov_hot_read_one);
      require("hot and offset request", cov_hot_offset);
      require("masked", cov_masked);
      require("late", cov_late);
    end else begin
      if (cov_start_cut != 3) fail($sformatf("%0d start cuts, expected 3", cov_start_cut));
      require("boundary race", cov_boundary_race);
      require("soft clear race", cov_soft_race);
      require("set and clear in one cycle", cov_set_clear_same);
      require("set at limit 15", cov_set_limit15);
      require("count at 15", cov_saturate);
      require("hot read", cov_hot_read_one);
    end
    if (seen_hot_set != cov_hot_set) fail("hot set events differ from the reference count");
    if (seen_hot != cov_hot_discard) fail("hot discards differ from the reference count");
    finish_run();
  end

endmodule
