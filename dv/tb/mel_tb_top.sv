// Top-level testbench of mel_top against the reference model
module mel_tb_top
  import mel_pkg::*;
  import mel_tb_pkg::*;
#(
    parameter int unsigned NUM_DC = NUM_DC_MAX,
    parameter int unsigned NUM_SG = NUM_SG_MAX
);

  localparam int ClockHalf = 5;
  localparam longint FirstCycle = -8;
  localparam longint ReleaseCycle = -2;
  localparam longint Never = 64'h3fff_ffff_ffff_ffff;

  // DUT ports
  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b1;
  logic                                          cmd_serial = 1'b0;
  logic       [       TS_W:0]                    time_bus;
  logic       [   NUM_DC-1:0]                    col_valid = '0;
  logic       [   NUM_DC-1:0]                    col_ready;
  col_hit_t   [   NUM_DC-1:0]                    col_hit = '0;
  logic       [   NUM_SG-1:0]                    strip_valid = '0;
  logic       [   NUM_SG-1:0]                    strip_ready;
  strip_hit_t [   NUM_SG-1:0]                    strip_hit = '0;
  logic       [   NUM_SG-1:0][STRIPS_PER_SG-1:0] strip_prompt = '0;
  logic       [NUM_LANES-1:0]                    lane_strobe = '0;
  logic       [NUM_LANES-1:0][      BLOCK_W-1:0] lane_block;

  mel_top #(
      .NUM_DC(NUM_DC),
      .NUM_SG(NUM_SG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_serial  (cmd_serial),
      .time_bus    (time_bus),
      .col_valid   (col_valid),
      .col_ready   (col_ready),
      .col_hit     (col_hit),
      .strip_valid (strip_valid),
      .strip_ready (strip_ready),
      .strip_hit   (strip_hit),
      .strip_prompt(strip_prompt),
      .lane_strobe (lane_strobe),
      .lane_block  (lane_block)
  );

  always #ClockHalf clk = ~clk;

  // Settings
  string                                       test_name = "unnamed";
  string                                       stim_file = "";
  int                                          seed = 1;
  longint                                      drain = 20000;
  longint                                      end_tick = -1;
  longint                                      max_cycles = 0;
  int                                          exact = 1;
  int                                          lanes_stall = 0;
  int                                          lane_skew = 5;
  int                                          verbose = 0;

  // Stimulus
  particle_t                                   pixels                  [        $];
  particle_t                                   strips                  [        $];
  reset_rec_t                                  resets                  [        $];
  bit                                          line_bits               [longint];
  longint                                      validate_ends           [        $];
  int                                          validate_tags           [        $];
  int                                          pixel_next = 0;
  int                                          strip_next = 0;
  int                                          reset_next = 0;

  // Front ends
  fe_hit_t                                     col_pending             [   NUM_DC] [$];
  fe_hit_t                                     strip_pending           [   NUM_SG] [$];
  logic       [ NUM_DC-1:0]                    col_accepted = '0;
  logic       [ NUM_SG-1:0][STRIPS_PER_SG-1:0] prompt_next;
  longint                                      fe_seq = 0;

  // Time and reset
  longint                                      cycle = FirstCycle - 1;
  longint                                      seg_origin = 0;
  longint                                      reset_from = FirstCycle;
  logic       [     TS_W:0]                    last_time_bus = '0;

  // Lanes
  longint                                      next_strobe             [NUM_LANES];
  logic       [BLOCK_W-1:0]                    lane_shown              [NUM_LANES];
  int                                          lane_changes            [NUM_LANES];
  longint                                      rng_state = 1;
  mel_lane_rx                                  rx;

  // Results
  bit                                          finished = 0;
  longint                                      words_checked = 0;
  longint                                      latency                 [        $];
  int                                          event_sizes             [        $];
  int                                          event_hits = 0;
  bit                                          in_event = 0;
  longint                                      event_start = -1;
  longint                                      loss_words = 0;
  longint                                      loss_overflow = 0;
  longint                                      loss_truncated = 0;
  longint                                      hits_matched = 0;

  // Random numbers for strobe stalls (xorshift, so runs repeat across tools)
  function automatic int unsigned random_below(int unsigned limit);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'($unsigned(rng_state) % 64'(limit));
  endfunction

  function automatic void finish_test(bit pass, string reason);
    if (finished) return;
    finished = 1;
    $display("%s %s seed=%0d %s", pass ? "PASS" : "FAIL", test_name, seed, reason);
    $finish;
  endfunction

  function automatic void fail(string reason);
    finish_test(0, $sformatf("tick %0d: %s", cycle - seg_origin, reason));
  endfunction

  // Stimulus file

  function automatic string strip_comment(string line);
    for (int i = 0; i < line.len(); i++) if (line[i] == "#") return line.substr(0, i - 1);
    return line;
  endfunction

  function automatic void insert_frame(longint tick, logic [FRAME_W-1:0] frame);
    for (int i = 0; i < FRAME_W; i++) line_bits[tick+longint'(i)] = frame[FRAME_W-1-i];
    if (frame[FRAME_W-1] && frame_crc_ok(frame)) begin
      validate_ends.push_back(tick + longint'(FRAME_W) - 1);
      validate_tags.push_back(int'(frame[9:4]));
    end
  endfunction

  function automatic void split(string line, ref string tokens[$]);
    int first;
    tokens.delete();
    first = -1;
    for (int i = 0; i <= line.len(); i++) begin
      bit blank;
      blank = i == line.len() || line[i] == " " || line[i] == "\t" || line[i] == "\n" ||
              line[i] == "\r";
      if (blank && first >= 0) begin
        tokens.push_back(line.substr(first, i - 1));
        first = -1;
      end else if (!blank && first < 0) begin
        first = i;
      end
    end
  endfunction

  function automatic longint number(string token);
    longint value;
    if ($sscanf(token, "%d", value) != 1) fail($sformatf("%s: bad number %s", stim_file, token));
    return value;
  endfunction

  function automatic void read_stimulus();
    int fd;
    int line_number;
    string line;
    string tokens[$];
    int value;
    particle_t item;

    fd = $fopen(stim_file, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open stimulus %s", stim_file));
      return;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      split(strip_comment(line), tokens);
      if (tokens.size() == 0) continue;
      case (tokens[0])
        "CFG": begin
          if (tokens.size() != 3)
            fail($sformatf("%s line %0d: bad setting", stim_file, line_number));
          else
            case (tokens[1])
              "drain": drain = number(tokens[2]);
              "exact": exact = int'(number(tokens[2]));
              "lanes_stall": lanes_stall = int'(number(tokens[2]));
              "lane_skew": lane_skew = int'(number(tokens[2]));
              "max_cycles": max_cycles = number(tokens[2]);
              default: ;
            endcase
        end
        "P", "S": begin
          if (tokens.size() < 5 || tokens.size() > 6) begin
            fail($sformatf("%s line %0d: bad particle", stim_file, line_number));
            break;
          end
          item.tick = number(tokens[1]);
          item.seq = fe_seq++;
          item.source = int'(number(tokens[2]));
          item.index = int'(number(tokens[3]));
          item.tot = int'(number(tokens[4]));
          item.extra = tokens.size() == 6 ? int'(number(tokens[5])) : 0;
          if (tokens[0] == "P") pixels.push_back(item);
          else strips.push_back(item);
          if ((tokens[0] == "P" && item.source >= int'(NUM_DC)) ||
              (tokens[0] == "S" && item.source >= int'(NUM_SG)))
            fail($sformatf("%s line %0d: no such source in this build", stim_file, line_number));
        end
        "F": begin
          if (tokens.size() != 3 || $sscanf(tokens[2], "%h", value) != 1)
            fail($sformatf("%s line %0d: bad frame", stim_file, line_number));
          insert_frame(number(tokens[1]), FRAME_W'(value));
        end
        "B": begin
          if (tokens.size() != 3) fail($sformatf("%s line %0d: bad bit", stim_file, line_number));
          line_bits[number(tokens[1])] = number(tokens[2]) != 0;
        end
        "R": begin
          if (tokens.size() != 3 || number(tokens[2]) < 1)
            fail($sformatf("%s line %0d: bad reset", stim_file, line_number));
          resets.push_back('{tick: number(tokens[1]), cycles: number(tokens[2])});
        end
        "END": begin
          if (tokens.size() != 2) fail($sformatf("%s line %0d: bad end", stim_file, line_number));
          end_tick = number(tokens[1]);
        end
        default:
        fail($sformatf("%s line %0d: unknown record %s", stim_file, line_number, tokens[0]));
      endcase
      if (finished) break;
    end
    $fclose(fd);
    if (end_tick < 0) fail($sformatf("%s: no END record", stim_file));

    pixels.sort with (item.tick * 64'd16777216 + item.seq);
    strips.sort with (item.tick * 64'd16777216 + item.seq);
    resets.sort with (item.tick);
  endfunction

  // Power-on reset falls after time zero, so every flop with an
  // asynchronous reset sees the edge before the first clock.
  initial #1 rst_n = 1'b0;

  initial begin
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("stim=%s", stim_file));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("verbose=%d", verbose));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    rx = new();
    read_stimulus();
    if (max_cycles == 0) max_cycles = end_tick + drain + 1;
    mel_check_config(exact);
    for (int l = 0; l < NUM_LANES; l++) begin
      int phase;
      phase = (l * lane_skew) % int'(LANE_STROBE_PERIOD);
      next_strobe[l] = longint'(phase);
      lane_shown[l] = '0;
      lane_changes[l] = 0;
    end
  end

  // Reset driver
  // rst_n moves at the falling edge, so the synchronizer never sees it change
  // on the edge that samples it.
  always @(negedge clk) begin
    if (cycle == ReleaseCycle) rst_n <= 1'b1;
    if (reset_next < resets.size() && cycle == resets[reset_next].tick) begin
      rst_n <= 1'b0;
      reset_from = cycle;
      seg_origin = Never;
    end
    if (reset_next < resets.size() &&
        cycle == resets[reset_next].tick + resets[reset_next].cycles) begin
      rst_n <= 1'b1;
      seg_origin = cycle + 2;
      reset_next++;
    end
    if (cycle == ReleaseCycle) seg_origin = cycle + 2;
  end

  // Cycle bookkeeping
  // The block below runs at the edge that ends cycle `cycle`, so it reads
  // every signal as it was during that cycle and drives the next cycle.
  always @(posedge clk) begin
    if (!finished) begin
      end_of_cycle();
      drive_next();
      cycle++;
    end
  end

  function automatic bit in_reset_window(longint k);
    return k >= reset_from && k <= seg_origin;
  endfunction

  function automatic void check_reset_outputs(longint k);
    if (col_ready != '0 || strip_ready != '0) fail("ready high in reset");
    if (time_bus != '0) fail($sformatf("time_bus %h in reset", time_bus));
    for (int l = 0; l < NUM_LANES; l++)
    if (lane_block[l] != IDLE_BLOCK)
      fail($sformatf("lane %0d shows %h in reset, not IDLE_BLOCK", l, lane_block[l]));
    if (k == seg_origin) last_time_bus = time_bus;
  endfunction

  function automatic void check_time_bus();
    logic [TS_W-1:0] step;
    step = time_bus[TS_W-1:0] - last_time_bus[TS_W-1:0];
    if (time_bus[TS_W] == last_time_bus[TS_W]) begin
      if (step != 1) fail($sformatf("time_bus went from %h to %h", last_time_bus, time_bus));
    end else if (step != 1 && time_bus[TS_W-1:0] != 0) begin
      fail($sformatf("time_bus epoch toggle from %h to %h", last_time_bus, time_bus));
    end
    last_time_bus = time_bus;
  endfunction

  function automatic void end_of_cycle();
    longint k;
    bit running;
    k = cycle;
    running = k >= seg_origin;
    if (k < FirstCycle) return;

    // Reset values and the first cycle after release
    if (in_reset_window(k)) check_reset_outputs(k);
    else if (running) check_time_bus();
    if (k == seg_origin) begin
      mel_model_reset(int'(NUM_DC), int'(NUM_SG));
      rx.reset();
      col_accepted = '0;
      in_event = 0;
    end

    // Column and strip handshakes
    for (int dc = 0; dc < NUM_DC; dc++) begin
      bit taken;
      taken = col_valid[dc] && col_ready[dc];
      if (running && k > seg_origin && col_ready[dc] == col_accepted[dc])
        fail($sformatf("col_ready[%0d] is %b after accepted=%b", dc, col_ready[dc], col_accepted[dc]
             ));
      col_accepted[dc] = taken;
      if (taken) begin
        if (!running) fail($sformatf("column %0d accepted a hit in reset", dc));
        mel_model_hit(k, dc, int'(col_hit[dc].addr), int'(col_hit[dc].epoch_idx),
                      int'(col_hit[dc].t), int'(col_hit[dc].tot));
      end
    end
    for (int g = 0; g < NUM_SG; g++) begin
      if (strip_valid[g] && strip_ready[g]) begin
        if (!running) fail($sformatf("strip group %0d accepted a hit in reset", g));
        mel_model_hit(k, int'(NUM_DC_MAX) + g, int'(strip_hit[g].strip),
                      int'(strip_hit[g].epoch_idx), int'(strip_hit[g].t), int'(strip_hit[g].tot));
      end
    end

    // Command line and prompt bits
    if (running) begin
      mel_model_cmd_bit(k, int'(cmd_serial));
      for (int g = 0; g < NUM_SG; g++)
      if (strip_prompt[g] != '0) mel_model_prompt(k, g, int'(strip_prompt[g]));
      mel_model_advance(k);
    end

    // Particles of this cycle capture the time bus
    while (pixel_next < pixels.size() && pixels[pixel_next].tick <= k) begin
      capture(pixels[pixel_next], 0);
      pixel_next++;
    end
    prompt_next = '0;
    while (strip_next < strips.size() && strips[strip_next].tick <= k) begin
      capture(strips[strip_next], 1);
      prompt_next[strips[strip_next].source][strips[strip_next].index] = 1'b1;
      strip_next++;
    end

    // Lanes
    for (int l = 0; l < NUM_LANES; l++) watch_lane(l, k);
    if (rx.error != "") fail(rx.error);
    while (rx.words.size() > 0) receive(rx.words.pop_front());

    // End of the test
    if (k >= end_tick + drain) finish_run();
    else if (k >= max_cycles) fail("watchdog: cycle limit reached");
  endfunction

  function automatic void capture(particle_t item, bit strip);
    fe_hit_t entry;
    int position;
    entry.offer = item.tick + longint'(item.tot) + 2 + longint'(item.extra);
    entry.seq = item.seq;
    entry.index = item.index;
    entry.epoch_idx = time_bus[TS_W];
    entry.t = time_bus[TS_W-1:0];
    entry.tot = item.tot;
    if (strip) begin
      position = strip_pending[item.source].size();
      while (position > 0 && strip_pending[item.source][position-1].offer > entry.offer) position--;
      strip_pending[item.source].insert(position, entry);
    end else begin
      position = col_pending[item.source].size();
      while (position > 0 && col_pending[item.source][position-1].offer > entry.offer) position--;
      col_pending[item.source].insert(position, entry);
    end
  endfunction

  // Strobes and holding-register rules of a lane
  function automatic void watch_lane(int l, longint k);
    if (in_reset_window(k)) begin
      rx.history[l]   = '0;
      lane_changes[l] = -1;
    end else begin
      // The cycle after a strobe or a reset shows the next block, so its
      // change is not counted.
      if (lane_changes[l] < 0) begin
        lane_changes[l] = 0;
      end else if (lane_block[l] != lane_shown[l]) begin
        lane_changes[l]++;
        if (lane_changes[l] > 1) fail($sformatf("lane %0d changed twice between strobes", l));
        else if (!rx.is_idle(lane_shown[l], rx.peek(l, lane_shown[l])))
          fail($sformatf("lane %0d replaced a formed block before its strobe", l));
      end
      if (lane_strobe[l]) begin
        rx.take(l, lane_block[l], k);
        lane_changes[l] = -1;
      end
    end
    lane_shown[l] = lane_block[l];
  endfunction

  // One word out of the receiver
  function automatic void receive(rx_word_t item);
    word_type_e word_type;
    int status;
    status = mel_check_word(longint'(item.word));
    words_checked++;
    if (verbose > 0) $display("rx %0d %h", item.strobe_tick - seg_origin, item.word);
    if (status != 0) begin
      fail($sformatf("word %h: %s", item.word, mel_check_message()));
      return;
    end

    word_type = word_type_e'(item.word[WORD_W-1-:4]);
    case (word_type)
      WT_HEADER: begin
        in_event = 1;
        event_hits = 0;
        event_start = -1;
        if (item.word[43:42] == KIND_VALIDATE) event_start = match_validate(int'(item.word[21:16]));
      end
      WT_PIXEL, WT_STRIP: event_hits++;
      WT_LOSS: begin
        loss_words++;
        loss_overflow += longint'(item.word[31:16]);
        loss_truncated += longint'(item.word[15:0]);
      end
      WT_TRAILER: begin
        if (in_event) event_sizes.push_back(event_hits);
        hits_matched += longint'(item.word[15:0]);
        if (event_start >= 0) latency.push_back(item.strobe_tick - event_start);
        in_event = 0;
        event_start = -1;
      end
      default: ;
    endcase
  endfunction

  // Last bit of the oldest VALIDATE frame with this tag; older frames became runs
  function automatic longint match_validate(int tag);
    while (validate_ends.size() > 0) begin
      longint last_bit;
      int frame_tag;
      last_bit  = validate_ends.pop_front();
      frame_tag = validate_tags.pop_front();
      if (last_bit < seg_origin) continue;
      if (frame_tag == tag) return last_bit;
    end
    return -1;
  endfunction

  function automatic void drive_next();
    longint n;
    n = cycle + 1;

    cmd_serial   <= line_bits.exists(n) ? line_bits[n] : 1'b0;
    strip_prompt <= prompt_next;

    for (int dc = 0; dc < NUM_DC; dc++) begin
      if (col_valid[dc] && col_ready[dc]) col_valid[dc] <= 1'b0;
      if ((!col_valid[dc] || col_ready[dc]) && col_pending[dc].size() > 0 &&
          col_pending[dc][0].offer <= n) begin
        fe_hit_t entry;
        entry = col_pending[dc].pop_front();
        col_valid[dc] <= 1'b1;
        col_hit[dc] <= '{
            addr: PIX_ADDR_W'(entry.index),
            epoch_idx: entry.epoch_idx,
            t: entry.t,
            tot: TOT_W'(entry.tot)
        };
      end
    end

    for (int g = 0; g < NUM_SG; g++) begin
      if (strip_valid[g] && strip_ready[g]) strip_valid[g] <= 1'b0;
      if ((!strip_valid[g] || strip_ready[g]) && strip_pending[g].size() > 0 &&
          strip_pending[g][0].offer <= n) begin
        fe_hit_t entry;
        entry = strip_pending[g].pop_front();
        strip_valid[g] <= 1'b1;
        strip_hit[g] <= '{
            strip: STRIP_IDX_W'(entry.index),
            epoch_idx: entry.epoch_idx,
            t: entry.t,
            tot: TOT_W'(entry.tot)
        };
      end
    end

    for (int l = 0; l < NUM_LANES; l++) begin
      lane_strobe[l] <= n == next_strobe[l];
      if (n == next_strobe[l]) begin
        next_strobe[l] += longint'(LANE_STROBE_PERIOD);
        if (lanes_stall > 0 && random_below(4) == 0)
          next_strobe[l] += longint'(random_below(lanes_stall)) + 1;
      end
    end
  endfunction

  // Percentile of a sorted queue
  function automatic longint percentile(longint values[$], int percent);
    int index;
    if (values.size() == 0) return -1;
    index = (values.size() * percent + 99) / 100 - 1;
    if (index < 0) index = 0;
    return values[index];
  endfunction

  function automatic void finish_run();
    int errors;
    longint sizes[$];
    longint expected;
    longint missing;
    string stats;

    mel_model_finish();
    errors = mel_check_end();
    if (errors != 0) begin
      fail($sformatf("%0d errors at end, last: %s", errors, mel_check_message()));
      return;
    end

    latency.sort();
    foreach (event_sizes[i]) sizes.push_back(longint'(event_sizes[i]));
    sizes.sort();
    expected = longint'(mel_check_stat(STAT_EXPECTED_HITS));
    missing = longint'(mel_check_stat(STAT_MISSING_HITS));
    stats = $sformatf("words=%0d events=%0d align_rounds=%0d", words_checked, event_sizes.size(),
                      rx.align_rounds);
    if (expected > 0)
      stats = {
        stats,
        $sformatf(
            " loss=%0d/%0d (%0.4f%%)", missing, expected, 100.0 * real'(missing) / real'(expected)
        )
      };
    if (latency.size() > 0)
      stats = {
        stats,
        $sformatf(
            " latency_p50=%0d latency_p99=%0d latency_max=%0d samples=%0d",
            percentile(
                latency, 50
            ),
            percentile(
                latency, 99
            ),
            latency[latency.size()-1],
            latency.size()
        )
      };
    if (sizes.size() > 0)
      stats = {
        stats,
        $sformatf(
            " event_hits_p50=%0d p90=%0d p99=%0d max=%0d",
            percentile(
                sizes, 50
            ),
            percentile(
                sizes, 90
            ),
            percentile(
                sizes, 99
            ),
            sizes[sizes.size()-1]
        )
      };
    if (loss_words > 0)
      stats = {
        stats,
        $sformatf(
            " loss_words=%0d overflow=%0d truncated=%0d matched=%0d",
            loss_words,
            loss_overflow,
            loss_truncated,
            hits_matched
        )
      };
    finish_test(1, stats);
  endfunction

endmodule
