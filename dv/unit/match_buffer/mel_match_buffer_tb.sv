// Unit testbench of mel_match_buffer
module mel_match_buffer_tb
  import mel_pkg::*;
  import mel_match_buffer_tb_pkg::*;
#(
    parameter int unsigned DEPTH = DC_DEPTH,
    parameter bit STRIP_PAYLOAD = 1'b0
);

  localparam int unsigned PayloadW = STRIP_PAYLOAD ? $bits(strip_payload_t) : $bits(dc_payload_t);
  localparam int unsigned UsedW = $clog2(DEPTH + 1);
  localparam int ClockHalf = 5;
  localparam int CreditTimeout = 3000;

  // DUT ports
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  tsx_t                           now;
  logic                           wr_valid;
  logic                           wr_drop;
  payload_bits_t                  wr_payload;
  tsx_t                           wr_t;
  logic                           wr_epoch;
  bcast_t                         bcast;
  horizon_t                       horizon;
  release_t                       rel;
  logic                           ne;
  logic                           credit;
  logic                           cp_valid;
  logic                           cp_ready;
  logic                           cp_marker;
  logic          [    SLOT_W-1:0] cp_slot;
  payload_bits_t                  cp_payload;
  ts_t                            cp_t;
  logic                           cp_epoch;
  logic          [LOSS_CNT_W-1:0] cp_loss;
  logic                           overflow;
  logic                           expired;
  logic          [     UsedW-1:0] used;

  // DUT with the payload type of its source
  if (STRIP_PAYLOAD) begin : g_strip
    mel_match_buffer_tb_dut #(
        .payload_t(strip_payload_t),
        .DEPTH    (DEPTH)
    ) u_dut (
        .*
    );
  end else begin : g_dc
    mel_match_buffer_tb_dut #(
        .payload_t(dc_payload_t),
        .DEPTH    (DEPTH)
    ) u_dut (
        .*
    );
  end

  always #(ClockHalf) clk = ~clk;

  // Testbench state
  mb_stim  stim;
  mb_model model;
  drive_t  next_drive;
  sample_t last_sample;
  string   test_name;
  int      seed;
  int      run_cycles;
  int      max_cycles;
  int      cycle;
  int      reset_left;
  bit      reset_request;
  int      credit_wait;
  int      tb_errors;
  string   required      [$];

  function automatic void tb_fail(string msg);
    tb_errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Port events for the directed counts
  int copies_by_slot [NUM_SLOTS];
  int markers_by_slot[NUM_SLOTS];
  int expired_seen;
  int expired_base;

  function automatic void expect_count(string what, int got, int expected);
    if (got != expected) tb_fail($sformatf("%s: %0d, expected %0d", what, got, expected));
  endfunction

  function automatic void expect_entries(string when, int expected);
    expect_count({"entries ", when}, last_sample.used, expected);
  endfunction

  function automatic void expect_expired(string when, int expected);
    expect_count({"expired ", when}, expired_seen - expired_base, expected);
  endfunction

  // Copies and marker of one window. Without drops, a window that claims no
  // hit sends no marker.
  function automatic void expect_window(string name, int slot, int copies);
    expect_count({"copies of the ", name, " window"}, copies_by_slot[slot], copies);
    expect_count({"markers of the ", name, " window"}, markers_by_slot[slot], copies > 0 ? 1 : 0);
  endfunction

  function automatic void apply_drive(drive_t d);
    now = d.now;
    wr_valid = d.wr_valid;
    wr_drop = d.wr_drop;
    wr_payload = d.wr_payload;
    wr_t = d.wr_t;
    wr_epoch = d.wr_epoch;
    bcast = d.bcast;
    horizon = d.horizon;
    rel = d.rel;
    cp_ready = d.cp_ready;
  endfunction

  // One clock: drive after the rising edge, sample at the falling edge. A
  // requested reset is asserted asynchronously inside the cycle and released
  // just after a rising edge, as the reset synchronizer does.
  task automatic tick();
    sample_t s;
    @(posedge clk);
    #1;
    if (!rst_n && reset_left == 0) rst_n = 1'b1;
    apply_drive(next_drive);
    #2;
    if (reset_request) begin
      rst_n = 1'b0;
      reset_request = 0;
    end
    @(negedge clk);
    s.cycle = cycle;
    s.rst_n = rst_n;
    s.in = next_drive;
    s.ne = ne;
    s.credit = credit;
    s.cp_valid = cp_valid;
    s.cp_marker = cp_marker;
    s.cp_slot = cp_slot;
    s.cp_payload = cp_payload;
    s.cp_t = cp_t;
    s.cp_epoch = cp_epoch;
    s.cp_loss = cp_loss;
    s.overflow = overflow;
    s.expired = expired;
    s.used = int'(used);
    model.push(s);
    last_sample = s;
    if (s.rst_n && s.cp_valid && s.in.cp_ready) begin
      if (s.cp_marker) markers_by_slot[s.cp_slot]++;
      else copies_by_slot[s.cp_slot]++;
    end
    if (s.rst_n && s.expired) expired_seen++;
    cycle++;
    if (!rst_n && reset_left > 0) reset_left--;

    // Watchdogs
    if (cycle > max_cycles) begin
      tb_fail($sformatf("watchdog: %0d cycles", max_cycles));
      finish_run();
    end
    if (stim.credits < MATCH_Q_DEPTH && !stim.stall && !(rst_n && s.credit)) credit_wait++;
    else credit_wait = 0;
    if (credit_wait > CreditTimeout) begin
      tb_fail("watchdog: no credit returned");
      finish_run();
    end
    if (model.errors >= model.max_errors) finish_run();

    next_drive = stim.next_cycle(rst_n || reset_left == 0, rst_n && s.credit);
  endtask

  task automatic run(int n);
    repeat (n) tick();
  endtask

  task automatic run_until_now(tsx_t target);
    int guard;
    guard = 0;
    while (stim.now != tsx_add(
        target, -1
    )) begin
      tick();
      guard++;
      if (guard > 300000) begin
        tb_fail("run_until_now never reached its tick");
        finish_run();
      end
    end
  endtask

  task automatic wait_idle(int limit);
    int n;
    n = 0;
    while (!(stim.idle() && model.idle())) begin
      tick();
      n++;
      if (n > limit) begin
        tb_fail($sformatf(
                "not idle after %0d cycles (%0d entries, %0d vectors in the model)",
                limit,
                model.entries.size(),
                model.vectors.size()
                ));
        return;
      end
    end
  endtask

  // Reset for n cycles. The first write after it lands in the first cycle
  // that shows rst_n high.
  task automatic reset_block(int n, bit write_after);
    reset_request = 1;
    reset_left = n;
    stim.on_reset();
    if (write_after) stim.add_write(stim.now, stim.cur, stim.random_payload());
    tick();
    while (!rst_n) tick();
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  // Four hits around the window of the current epoch starting at start
  task automatic edge_window(tsx_t start, int width, logic epoch);
    run_until_now(tsx_add(start, width + 2));
    stim.add_write(tsx_add(start, -1), epoch, stim.random_payload());
    stim.add_write(start, epoch, stim.random_payload());
    if (width > 0) stim.add_write(tsx_add(start, width), epoch, stim.random_payload());
    stim.add_write(tsx_add(start, width + 1), epoch, stim.random_payload());
  endtask

  task automatic test_edges();
    tsx_t s1;
    tsx_t s2;
    tsx_t s3;
    tsx_t v;
    required = '{
        "edge_start",
        "edge_end",
        "edge_outside",
        "window_wraps_2e18",
        "window_wraps_2e16",
        "vector_with_hits"
    };
    s1 = tsx_t'((1 << TSX_W) - 5);
    s2 = tsx_add(s1, 150);
    s3 = tsx_add(s2, 150);
    stim.set_epoch(0, 30, 10, 40, ts_t'(tsx_add(s2, 3)));
    stim.set_epoch(1, 50, 0, 40, ts_t'(17));
    stim.ep[1].live = 1;
    wait_idle(2000);

    // Window across the 2^18 wrap of T_x
    edge_window(s1, 10, 0);
    stim.add_window(s1);
    wait_idle(2000);

    // Window across the 2^16 wrap of the output time
    edge_window(s2, 10, 0);
    stim.add_window(s2);
    wait_idle(2000);

    // One-tick window of index 1, and an index-0 hit on the same tick
    run_until_now(tsx_add(s3, 2));
    stim.add_write(tsx_add(s3, -1), 1, stim.random_payload());
    stim.add_write(s3, 1, stim.random_payload());
    stim.add_write(tsx_add(s3, 1), 1, stim.random_payload());
    stim.add_write(s3, 0, stim.random_payload());
    v = tsx_add(s3, stim.ep[1].latency);
    stim.add_validation(v);
    wait_idle(2000);
  endtask

  task automatic test_full();
    tsx_t start;
    tsx_t finish;
    int   width;
    int   dfe;
    required = '{
        "drop_full",
        "drop_out_of_order",
        "drop_during_match",
        "bcast_while_full",
        "marker_with_loss",
        "edge_write_last_tick",
        "bcast_at_credit_limit",
        "drop_merge"
    };
    dfe = 30;
    width = 2 * DEPTH + 60;
    stim.set_epoch(0, 60, width, dfe, ts_t'(stim.rng.next()));
    wait_idle(2000);

    // Fill under a pending window with the copier stalled, then overflow
    stim.stall = 1;
    start = tsx_add(stim.now, -20);
    finish = tsx_add(start, width);
    stim.add_window(start);
    for (int i = 0; i < DEPTH + 8; i++) begin
      tsx_t t;
      t = tsx_add(stim.now, i + 1 - stim.rng.range(0, dfe));
      if (tsx_before(t, start)) t = start;
      stim.add_write(t, 0, stim.random_payload());
    end

    // Edge hit on the last tick the window allows, dropped on the full buffer
    stim.add_write_at(tsx_add(finish, dfe), finish, 0, stim.random_payload());

    // Two more windows: one overlapping, one waiting for a credit
    stim.add_window(tsx_add(start, 5));
    stim.add_window(tsx_add(start, 9));
    run(width + dfe + 40);

    // Drops while the stalled vectors hold the buffer
    for (int i = 0; i < 6; i++)
      stim.add_write(tsx_add(stim.now, i + 1 - stim.rng.range(0, dfe)), 0, stim.random_payload());
    run(20);
    stim.stall = 0;
    stim.ready_permille = 500;
    wait_idle(20000);

    // The same edge with room in the buffer
    stim.ready_permille = 1000;
    start = tsx_add(stim.now, -10);
    finish = tsx_add(start, 20);
    stim.set_epoch(0, 60, 20, dfe, stim.ep[0].base);
    stim.add_window(start);
    stim.add_write(tsx_add(stim.now, 1), 0, stim.random_payload());
    stim.add_write_at(tsx_add(finish, dfe), finish, 0, stim.random_payload());
    wait_idle(20000);
  endtask

  task automatic test_credit();
    tsx_t v;
    required = '{
        "bcast_four_apart",
        "bcast_at_credit_limit",
        "bcast_on_returned_credit",
        "vector_with_hits",
        "far_entry_matched",
        "far_horizon",
        "marker_with_loss"
    };
    stim.set_epoch(0, 10, 10, 10, ts_t'(stim.rng.next()));
    wait_idle(2000);
    for (int round = 0; round < 3; round++) begin
      stim.stall = 1;
      for (int i = 0; i < 3; i++)
      stim.add_write(tsx_add(stim.now, 1 - i), 0, stim.random_payload());
      v = tsx_add(stim.now, 12);
      stim.add_validation(v);
      stim.add_validation(v);
      stim.add_validation(tsx_add(v, 1));
      stim.hit_cover("same_tick_pair");
      run(60);
      stim.stall = 0;
      stim.ready_permille = round == 0 ? 1000 : 400;
      wait_idle(5000);
    end
    far_wait();
  endtask

  // Broadcasts held past ENTRY_FAR_AGE: the held hits and a drop turn far,
  // the far horizon kills none of them, and the far window still claims
  // them with the drop's count
  task automatic far_wait();
    tsx_t first_t;
    stim.ready_permille = 1000;
    stim.hold_bcast = 1;
    first_t = stim.now;
    for (int i = 0; i < 3; i++) stim.add_write(tsx_add(first_t, -i), 0, stim.random_payload());
    stim.add_write(tsx_add(first_t, -1), 0, stim.random_payload(), 1'b1);
    stim.add_window(tsx_add(first_t, -4));
    run(int'(ENTRY_FAR_AGE) + 4 * int'(DEPTH) + 100);
    stim.add_write(stim.now, 0, stim.random_payload());
    stim.add_validation(stim.now);
    stim.hold_bcast = 0;
    wait_idle(5000);
  endtask

  // Send the oldest held broadcast and hold the rest again
  task automatic send_one_broadcast();
    int earlier;
    int n;
    earlier = stim.bcast_count;
    stim.hold_bcast = 0;
    n = 0;
    while (stim.bcast_count == earlier && n < 1000) begin
      tick();
      n++;
    end
    stim.hold_bcast = 1;
    if (stim.bcast_count == earlier) tb_fail("held broadcast never sent");
  endtask

  // Timing of the far cases
  localparam int FarLatency = 40;
  localparam int FarWidth = 15;
  localparam int FarDfe = 300;

  // Epoch 0 at the far timing, counts cleared and every broadcast held
  task automatic start_far_case();
    stim.set_epoch(0, FarLatency, FarWidth, FarDfe, ts_t'(stim.rng.next()));
    stim.ready_permille = 1000;

    // The model trails the ports, so let it see the first write before waiting
    run(Lookahead + 4);
    wait_idle(5000);
    run(Lookahead + 4);
    copies_by_slot = '{default: 0};
    markers_by_slot = '{default: 0};
    expired_base = expired_seen;
    stim.hold_bcast = 1;
  endtask

  // Hits i = from to to - 1 of a window, each at (step * i + shift) modulo the
  // window length
  function automatic void write_window_hits(tsx_t start, int from, int to, int step, int shift);
    for (int i = from; i < to; i++)
      stim.add_write(tsx_add(start, (step * i + shift) % (FarWidth + 1)), 0, stim.random_payload());
  endfunction

  // Validation on the tick that closes the window
  task automatic validate_window(tsx_t start);
    run_until_now(tsx_add(start, FarLatency + FarWidth));
    stim.add_window(start);
  endtask

  // Until the latest hit that the window can claim has arrived
  task automatic run_until_complete(tsx_t start);
    run_until_now(tsx_add(start, FarWidth + FarDfe + 2));
  endtask

  task automatic send_held_broadcasts();
    stim.hold_bcast = 0;
    run(HorizonHold + 3 * int'(DEPTH) + 60);
  endtask

  task automatic expect_drained(string when, int expired_count);
    run(2 * int'(DEPTH) + 40);
    expect_entries(when, 0);
    expect_expired(when, expired_count);
  endtask

  // Broadcasts held for more than 2^17 ticks. The first window goes once its
  // hits read as future to an unmarked compare, followed by a window that has
  // just turned far and holds near hits. The last two go back to back when
  // the same 18-bit ticks come round again. One is a far window about 195,000
  // ticks old, the other a near window on the ticks of the first window's
  // late half and of the hits after it. Sending them together keeps the
  // horizon far while the near window compares.
  task automatic test_far();
    localparam int HalfRange = 1 << (TSX_W - 1);
    localparam int FirstAge = HalfRange + 2000;
    localparam int YoungAge = 65800;
    int   fillers;
    int   first_hits;
    int   between;
    int   young;
    int   held;
    int   late;
    int   stored;
    int   first_slot;
    int   young_slot;
    int   held_slot;
    int   alias_slot;
    tsx_t first_start;
    tsx_t young_start;
    tsx_t held_start;
    tsx_t alias_start;
    required = '{
        "far_horizon",
        "far_entry_matched",
        "far_match_past_half_range",
        "far_entry_in_near_window",
        "far_kill_past_half_range",
        "vector_with_hits"
    };
    if (DEPTH >= 8) required.push_back("near_entry_in_far_window");
    first_hits = DEPTH < 8 ? 2 : int'(DEPTH) / 4;
    fillers = first_hits / 2;
    between = DEPTH < 8 ? 1 : int'(DEPTH) / 8;
    young = int'(DEPTH) / 8;
    held = DEPTH < 8 ? 1 : int'(DEPTH) / 8;
    late = int'(DEPTH) / 8;
    start_far_case();

    // First window, half of its hits in the places of dead fillers
    first_start = tsx_add(stim.now, -60);
    stim.add_window(first_start);
    for (int i = 0; i < fillers; i++) begin
      stim.add_write(tsx_add(first_start, -1 - i), 0, stim.random_payload());
      stim.add_write(tsx_add(first_start, (7 * i) % (FarWidth + 1)), 0, stim.random_payload());
    end
    run(2 * int'(DEPTH) + 20);
    write_window_hits(first_start, fillers, first_hits, 7, 0);

    // Hits just after the first window
    for (int i = 0; i < between; i++)
      stim.add_write(tsx_add(first_start, FarWidth + 1 + i), 0, stim.random_payload());
    run(int'(DEPTH) + 20);
    stored = first_hits + between;
    expect_entries("before the stall", stored);
    expect_expired("fillers", fillers);

    // Two windows on hits written under the far horizon. The young window is
    // sent just after it turns far, while its hits are still near.
    young_start = tsx_add(first_start, FirstAge - YoungAge);
    held_start  = tsx_add(young_start, 100);
    run_until_now(tsx_add(young_start, FarWidth + 5));
    write_window_hits(young_start, 0, young, 5, 0);
    validate_window(young_start);
    run_until_now(tsx_add(held_start, 20));
    for (int i = 0; i < held; i++)
      stim.add_write(tsx_add(held_start, FarWidth - i), 0, stim.random_payload());
    validate_window(held_start);
    run(int'(DEPTH) + 20);
    stored += young + held;
    expect_entries("under the far horizon", stored);

    // Past half the range, so the oldest times read as future to a plain compare
    run_until_now(tsx_add(first_start, FirstAge));
    expect_entries("past half the range", stored);
    expect_expired("during the stall", fillers);

    // First and young window, with the held one kept back
    first_slot = stim.slot;
    young_slot = (first_slot + 1) % NUM_SLOTS;
    held_slot  = (first_slot + 2) % NUM_SLOTS;
    alias_slot = (first_slot + 3) % NUM_SLOTS;
    send_one_broadcast();
    send_one_broadcast();
    run(HorizonHold + 2 * int'(DEPTH) + 40);
    expect_window("first", first_slot, first_hits);
    expect_window("young", young_slot, young);
    expect_entries("after the first windows", stored);

    // Near hits on the ticks of the first window one range later
    alias_start = tsx_add(first_start, 8);
    run_until_now(tsx_add(alias_start, FarWidth + late + 4));
    for (int i = 0; i < late; i++) begin
      stim.add_write(tsx_add(alias_start, (3 * i) % (FarWidth + 1)), 0, stim.random_payload());
      stim.add_write(tsx_add(alias_start, FarWidth + 1 + i), 0, stim.random_payload());
    end
    validate_window(alias_start);
    stored += 2 * late;
    run(10);
    expect_entries("before the last windows", stored);
    expect_expired("before the last windows", fillers);

    // Held and near window back to back
    run_until_complete(alias_start);
    send_held_broadcasts();
    expect_window("held", held_slot, held);
    expect_window("near", alias_slot, late);

    // Every far entry dies under the near horizon. The young and held hits are
    // between 2^17 and 2^18 ticks old, so only their far marks can kill them.
    expect_drained("after the stall", fillers + between + late);
  endtask

  // Two windows on the same 18-bit ticks, one range apart, both held until
  // the younger one is marked far. The older window then finds the younger
  // hits in its range although they came after its mark, and the younger
  // window finds the older hits, which were already far at its mark. Each
  // window must claim only its own hits.
  task automatic test_far_alias();
    int   count;
    int   old_slot;
    int   new_slot;
    tsx_t start;
    required = '{
        "far_mark",
        "far_skip_written_after_mark",
        "far_skip_far_at_mark",
        "far_entry_matched",
        "far_horizon",
        "vector_with_hits"
    };
    count = DEPTH < 8 ? 1 : int'(DEPTH) / 8;
    start_far_case();

    // Older window and its hits
    start = tsx_add(stim.now, -60);
    old_slot = stim.slot;
    new_slot = (old_slot + 1) % NUM_SLOTS;
    stim.add_window(start);
    write_window_hits(start, 0, count, 3, 0);
    run(2 * int'(DEPTH) + 20);
    expect_entries("of the older window", count);

    // Younger hits on the same ticks 2^18 later, then their window
    run(1000);
    run_until_now(tsx_add(start, FarWidth + 5));
    write_window_hits(start, 0, count, 5, 1);
    validate_window(start);
    run(int'(DEPTH) + 20);
    expect_entries("before the younger mark", 2 * count);

    // Past the younger window's mark, then both go back to back
    run(int'(FAR_AGE) - FarLatency - FarWidth + 50);
    expect_entries("at the younger mark", 2 * count);
    send_held_broadcasts();
    expect_window("older", old_slot, count);
    expect_window("younger", new_slot, count);
    expect_drained("after the windows", 0);
  endtask

  // A window held past its far mark finds places that it noted at the mark
  // freed and written again with hits on its ticks one range later. Those
  // places held hits of an older window, which the stalled copier kept past
  // the mark. The far window must claim only its own hits, and a younger
  // window on the same ticks takes the new ones.
  task automatic test_far_reuse();
    int   count;
    int   reused;
    int   older_slot;
    int   far_slot;
    int   young_slot;
    tsx_t older_start;
    tsx_t start;
    required = '{
        "far_mark",
        "far_skip_written_after_mark",
        "far_entry_matched",
        "far_match_past_half_range",
        "far_horizon",
        "vector_with_hits"
    };
    count  = DEPTH < 8 ? 1 : int'(DEPTH) / 8;
    reused = int'(DEPTH) - count;
    start_far_case();

    // Older window just before the far one, and every place filled
    older_start = tsx_add(stim.now, -60);
    start = tsx_add(older_start, 40);
    older_slot = stim.slot;
    far_slot = (older_slot + 1) % NUM_SLOTS;
    young_slot = (older_slot + 2) % NUM_SLOTS;
    stim.add_window(older_start);
    stim.add_window(start);
    write_window_hits(older_start, 0, reused, 1, 0);
    write_window_hits(start, 0, count, 7, 0);
    run(2 * int'(DEPTH) + 20);
    expect_entries("of both windows", int'(DEPTH));

    // The older window goes with the copier stalled, so its hits die under
    // the far window's start but keep their places past its mark. Only the
    // first of them is freed, because the copier's output register already
    // holds its copy.
    run_until_complete(older_start);
    stim.stall = 1;
    send_one_broadcast();
    run(HorizonHold + 2 * int'(DEPTH) + 40);
    expect_count("copies of the stalled window", copies_by_slot[older_slot], 0);
    expect_entries("behind the stalled copier", int'(DEPTH) - 1);
    run_until_now(tsx_add(start, int'(FAR_AGE) + 10));
    expect_entries("at the far mark", int'(DEPTH) - 1);
    stim.stall = 0;
    run(HorizonHold + 2 * int'(DEPTH) + 40);
    expect_window("older", older_slot, reused);
    expect_entries("after the older window", count);

    // New hits on the far window's ticks one range later take the freed places
    run_until_now(tsx_add(start, FarWidth + 5));
    write_window_hits(start, 0, reused, 5, 1);
    validate_window(start);
    run(2 * int'(DEPTH) + 20);
    expect_entries("before the last windows", int'(DEPTH));

    // Far and young window back to back
    run_until_complete(start);
    send_held_broadcasts();
    expect_window("far", far_slot, count);
    expect_window("young", young_slot, reused);
    expect_drained("after the windows", 0);
  endtask

  task automatic test_release();
    tsx_t   first_t;
    tsx_t   start;
    drive_t d;
    required = '{
        "release_with_entries",
        "release_with_records",
        "released_entry_in_window",
        "released_record_in_window",
        "epoch_switch",
        "vector_with_hits",
        "freed_behind_older"
    };
    stim.auto_release = 0;
    stim.set_epoch(0, 600, 40, 30, ts_t'(stim.rng.next()));
    wait_idle(5000);

    // Index 0 fills and overflows, the head is claimed and held
    first_t = stim.now;
    for (int i = 0; i < DEPTH + 6; i++)
      stim.add_write(tsx_add(stim.now, i + 1 - stim.rng.range(0, 20)), 0, stim.random_payload());
    stim.stall = 1;
    start = tsx_add(first_t, -20);
    stim.add_window(start);
    run(DEPTH + 100);

    // Switch to index 1, then release index 0 with its entries and records
    stim.switch_epoch(20, 10, 20, ts_t'(stim.rng.next()));
    for (int i = 0; i < 4; i++) stim.add_write(stim.now, 1, stim.random_payload());
    run(30);
    d = next_drive;
    stim.force_release(d, 0);
    next_drive = d;
    run(ReleaseGap + 4);

    // Index 0 again, with a window over the old entries' ticks
    stim.switch_epoch(age_of(stim.now, first_t) - (int'(DEPTH) + 30), int'(DEPTH) + 150, 20,
                      ts_t'(stim.rng.next()));
    stim.add_validation(tsx_add(stim.now, -1));
    for (int i = 0; i < 3; i++) stim.add_write(stim.now, 0, stim.random_payload());
    run(200);
    stim.stall = 0;
    stim.ready_permille = 700;
    d = next_drive;
    stim.force_release(d, 1);
    next_drive = d;
    wait_idle(20000);
    held_behind_old();
  endtask

  // Two hits of a long-latency index stay claimable while hits of a new
  // index with no retention die behind them. Their places must be reused,
  // so the buffer never fills.
  task automatic held_behind_old();
    int     spacing;
    int     count;
    int     latency;
    logic   old_idx;
    tsx_t   old_t;
    drive_t d;
    spacing = int'(DEPTH) + 16;
    count = 4 * int'(DEPTH);
    latency = count * spacing + 500;
    old_idx = stim.cur;
    stim.stall = 0;
    stim.ready_permille = 1000;
    stim.set_epoch(int'(old_idx), latency, 20, 10, ts_t'(stim.rng.next()));
    old_t = stim.now;
    stim.add_write(old_t, old_idx, stim.random_payload());
    stim.add_write(old_t, old_idx, stim.random_payload());
    run(12);

    stim.switch_epoch(0, 0, 4, ts_t'(stim.rng.next()));
    for (int i = 0; i < count; i++) begin
      stim.add_write(stim.now, stim.cur, stim.random_payload());
      if (i % 3 == 0) stim.add_validation(stim.now);
      run(spacing);
    end

    // The old hits are claimed last, then their index is released
    stim.add_validation(tsx_add(old_t, latency + 10));
    wait_idle(20000);
    d = next_drive;
    stim.force_release(d, old_idx);
    next_drive = d;
    wait_idle(20000);
  endtask

  task automatic random_knobs();
    int hit_choice  [4] = '{100, 300, 600, 950};
    int val_choice  [3] = '{10, 40, 120};
    int ready_choice[4] = '{200, 600, 900, 1000};
    stim.hit_permille = hit_choice[stim.rng.below(4)];
    stim.val_permille = val_choice[stim.rng.below(3)];
    stim.ready_permille = ready_choice[stim.rng.below(4)];
    stim.drop_permille = stim.rng.chance(300) ? 20 : 0;
    stim.edge_permille = 200;
    stim.pair_permille = 60;
    stim.switch_permille = stim.rng.chance(500) ? 4 : 0;
    stim.hold_bcast = stim.rng.chance(150);
    stim.stall = !stim.hold_bcast && stim.rng.chance(100);
  endtask

  task automatic test_reset();
    required = '{"reset_mid_traffic", "write_first_cycle_after_reset", "write_after_reset_matched"};
    stim.set_epoch(0, 40, 20, 20, ts_t'(stim.rng.next()));
    for (int round = 0; round < 3; round++) begin
      stim.hit_permille   = 700;
      stim.val_permille   = 60;
      stim.ready_permille = 600;
      run(300 + 50 * round);
      reset_block(2 + round, 1);
      stim.hit_permille = 0;
      stim.val_permille = 0;
      stim.add_window(tsx_add(stim.now, -5));
      run(20);
    end
  endtask

  task automatic test_random();
    int phase_cycles;
    int reset_phase;
    int phases;
    required = '{
        "vector_with_hits",
        "copy",
        "drop_full",
        "marker_with_loss",
        "epoch_switch",
        "release",
        "edge_start",
        "edge_end",
        "write_open_outcome",
        "freed_behind_older"
    };
    stim.set_epoch(0, stim.rng.range(0, 120), stim.rng.range(0, 40), stim.rng.range(0, 40),
                   ts_t'(stim.rng.next()));
    phase_cycles = 1500;
    phases = run_cycles / phase_cycles;
    reset_phase = phases / 2;
    for (int p = 0; p < phases; p++) begin
      random_knobs();
      if (p == 0) stim.switch_permille = 4;
      if (p == reset_phase) begin
        run(stim.rng.range(0, phase_cycles));
        reset_block(stim.rng.range(1, 4), 1);
      end
      run(phase_cycles);
    end
  endtask

  // ---------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------

  task automatic drain();
    int n;
    stim.hit_permille = 0;
    stim.val_permille = 0;
    stim.switch_permille = 0;
    stim.hold_bcast = 0;
    stim.stall = 0;
    stim.ready_permille = 1000;
    stim.auto_release = 1;
    stim.draining = 1;
    n = 0;
    while (!(stim.idle() && model.idle() && !stim.switching)) begin
      tick();
      n++;
      if (n > 20000) begin
        tb_fail("drain did not finish");
        break;
      end
    end
    run(Lookahead + 4);
  endtask

  function automatic void report();
    int missing;
    foreach (stim.coverage[name]) begin
      if (model.coverage.exists(name)) model.coverage[name] += stim.coverage[name];
      else model.coverage[name] = stim.coverage[name];
    end
    foreach (model.coverage[name]) $display("COVER %-28s %0d", name, model.coverage[name]);
    missing = 0;
    foreach (required[i]) begin
      if (!model.coverage.exists(required[i])) begin
        $display("ERROR cover point %s not reached", required[i]);
        missing++;
      end
    end
    tb_errors += missing;
  endfunction

  task automatic finish_run();
    int total;
    model.final_check(cycle, last_sample.used);
    report();
    total = tb_errors + model.errors + stim.errors;
    $display("cycles %0d, broadcasts %0d, overflow latency %0d, peak drop-record states %0d",
             cycle, model.bcasts, model.overflow_latency, model.peak_candidates);
    if (total == 0) begin
      $display("RESULT PASS %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("RESULT FAIL %s seed %0d (%0d errors)", test_name, seed, total);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    tsx_t start_time;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    $display("mel_match_buffer_tb DEPTH %0d payload %0d bits, test %s seed %0d", DEPTH, PayloadW,
             test_name, seed);

    // Start a little before the 2^18 wrap so that random runs cross it
    start_time = tsx_t'((1 << TSX_W) - 3000);
    if (test_name == "edges") start_time = tsx_t'((1 << TSX_W) - 160);
    stim = new(DEPTH, longint'(seed), start_time);
    model = new(DEPTH, PayloadW);
    model.verbose = $test$plusargs("trace");
    next_drive = '{default: '0};
    apply_drive(next_drive);

    // Reset from time zero, then one stored write and one direct drop that
    // teaches the checker the overflow_o latency
    reset_left = 3;
    stim.add_write(tsx_add(start_time, 1), 0, stim.random_payload());
    stim.add_write(start_time, 0, stim.random_payload(), 1'b1);
    while (!rst_n) tick();

    case (test_name)
      "edges": test_edges();
      "full": test_full();
      "credit": test_credit();
      "release": test_release();
      "reset": test_reset();
      "random": test_random();
      "far": test_far();
      "far_alias": test_far_alias();
      "far_reuse": test_far_reuse();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    finish_run();
  end

endmodule

// The match core behind the testbench's untyped payload bus
module mel_match_buffer_tb_dut
  import mel_pkg::*;
  import mel_match_buffer_tb_pkg::*;
#(
    parameter type payload_t = dc_payload_t,
    parameter int unsigned DEPTH = DC_DEPTH,
    localparam int unsigned UsedW = $clog2(DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  tsx_t                           now,
    input  logic                           wr_valid,
    input  logic                           wr_drop,
    input  payload_bits_t                  wr_payload,
    input  tsx_t                           wr_t,
    input  logic                           wr_epoch,
    input  bcast_t                         bcast,
    input  horizon_t                       horizon,
    input  release_t                       rel,
    output logic                           ne,
    output logic                           credit,
    output logic                           cp_valid,
    input  logic                           cp_ready,
    output logic                           cp_marker,
    output logic          [    SLOT_W-1:0] cp_slot,
    output payload_bits_t                  cp_payload,
    output ts_t                            cp_t,
    output logic                           cp_epoch,
    output logic          [LOSS_CNT_W-1:0] cp_loss,
    output logic                           overflow,
    output logic                           expired,
    output logic          [     UsedW-1:0] used
);

  payload_t wr_payload_typed;
  payload_t cp_payload_typed;
  logic     full;
  logic     stored;

  assign wr_payload_typed = payload_t'(wr_payload[$bits(payload_t)-1:0]);
  assign cp_payload = payload_bits_t'(cp_payload_typed);

  mel_match_buffer #(
      .payload_t(payload_t),
      .DEPTH    (DEPTH)
  ) u_match_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_i       (now),
      .wr_valid_i  (wr_valid),
      .wr_drop_i   (wr_drop),
      .wr_payload_i(wr_payload_typed),
      .wr_t_i      (wr_t),
      .wr_epoch_i  (wr_epoch),
      .wr_stored_o (stored),
      .bcast_i     (bcast),
      .horizon_i   (horizon),
      .release_i   (rel),
      .ne_o        (ne),
      .credit_o    (credit),
      .cp_valid_o  (cp_valid),
      .cp_ready_i  (cp_ready),
      .cp_marker_o (cp_marker),
      .cp_slot_o   (cp_slot),
      .cp_payload_o(cp_payload_typed),
      .cp_t_o      (cp_t),
      .cp_epoch_o  (cp_epoch),
      .cp_loss_o   (cp_loss),
      .overflow_o  (overflow),
      .expired_o   (expired),
      .full_o      (full),
      .used_o      (used)
  );

  // Full means every place is taken, and a place freed in the cycle of a
  // write already takes it
  a_full_is_used :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> used == UsedW'(DEPTH));

  // A write is stored when it is offered, not dropped and finds room
  a_stored_write :
  assert property (@(posedge clk) disable iff (!rst_n) stored == (wr_valid && !wr_drop && !full));

endmodule
