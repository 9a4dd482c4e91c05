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
  col_hit_t   [   NUM_DC-1:0]                    col_hit;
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

  // A column front end with its time capture matched to the block's input
  // register puts time_bus straight onto the bus in the cycle of its stamp,
  // so its hit can be accepted in the tick it was stamped.
  col_hit_t   [   NUM_DC-1:0]                    col_hit_held = '0;
  logic       [   NUM_DC-1:0]                    col_live = '0;

  always_comb begin
    for (int dc = 0; dc < int'(NUM_DC); dc++) begin
      col_hit[dc] = col_hit_held[dc];
      if (col_live[dc]) {col_hit[dc].epoch_idx, col_hit[dc].t} = time_bus;
    end
  end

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
  bit                                          reg_track = 0;
  longint                                      hang_limit = 200000;
  longint                                      strobe_stop = -1;
  longint                                      strobe_resume = -1;
  longint                                      spell_from              [        $];
  longint                                      spell_until             [        $];
  bit                                          expect_hang = 0;
  int                                          min_validations = 0;
  int                                          loss_limit_ppm = -1;
  int                                          latency_limit = -1;
  int                                          svc_after_events = 0;
  bit                                          frame_first = 0;

  // Stimulus
  particle_t                                   pixels                  [        $];
  particle_t                                   strips                  [        $];
  particle_t                                   live_pixels             [        $];
  reset_rec_t                                  resets                  [        $];
  bit                                          line_bits               [longint];
  longint                                      validate_ends           [        $];
  int                                          validate_tags           [        $];
  logic       [FRAME_W-1:0]                    frames                  [longint];
  upset_t                                      upsets                  [        $];
  int                                          upset_next = 0;
  int                                          pixel_next = 0;
  int                                          live_next = 0;
  int                                          live_waiting = 0;
  int                                          strip_next = 0;
  int                                          reset_next = 0;

  // Commands of the F records as a locked line decodes them. An epoch
  // switch takes the address past the register map.
  localparam int LineSwitch = 256;
  typedef struct {
    longint tick;
    bit     read;
    int     addr;
    int     data;
  } line_cmd_t;

  // Front ends
  // Hits waiting per bus, the double columns first and then the strip groups
  fe_hit_t                                     fe_pending       [NUM_DC+NUM_SG] [$];
  longint                                      hits_captured = 0;
  longint                                      hits_accepted = 0;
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
  longint                                      slice_latency           [        $];
  longint                                      slice_start = -1;
  int                                          event_sizes             [        $];
  int                                          event_hits = 0;
  bit                                          in_event = 0;
  longint                                      event_start = -1;
  longint                                      loss_words = 0;
  longint                                      loss_overflow = 0;
  longint                                      loss_truncated = 0;
  longint                                      hits_matched = 0;

  // Register replies and monitor accounting
  localparam int GlobalCounterBase = NUM_SRC_MAX * 4;
  localparam int NumGlobalCounters = 18;
  localparam int GlobalFrameWords = (NumGlobalCounters * CNT_W + 43) / 44;
  localparam int NumCounters = GlobalCounterBase + NumGlobalCounters;
  localparam int TmrCounter = GlobalCounterBase + 12;
  localparam int CfgW = $bits(cfg_t);
  localparam int GlobalFieldBase = 2 * $bits(epoch_cfg_t);
  reg_read_t             reg_reads             [          $];
  longint                write_ticks           [int]         [$];
  longint                svc_sum               [NumCounters];
  int                    snapshot_counter = -1;
  longint                snapshot_low = 0;
  longint                snapshot_adjust = 0;
  longint                snapshot_tick = -1;
  int                    svc_next_group = 0;
  int                    svc_group = 0;
  int                    svc_words_left = 0;
  int                    svc_words_total = 0;
  logic      [44*18-1:0] svc_bits;
  longint                svc_frames = 0;
  svc_write_t            svc_writes            [          $];
  svc_frame_t            svc_received          [          $];
  word_t                 replies               [          $];
  localparam longint DecodeDelay = 5;

  // Service frames against events
  localparam int DeferNever = 'hffff;
  localparam int SvcMaxDeferReset = 'h1000;
  longint                defer_ticks           [          $];
  int                    defer_values          [          $];
  int                    svc_limit_frame = 0;
  longint                svc_build_limit = -1;
  bit                    svc_bound_taken = 0;

  // Counter readout at the end of the test
  localparam int DumpInterval = 256;
  localparam int DumpSyncs = 32;
  localparam longint DumpLimit = 60000;
  bit                    dump_started = 0;
  longint                dump_snapshot = -1;
  int                    dump_frames = 0;
  bit                    dump_seen             [          16];
  string                 counter_result = "";

  // Configuration upsets
  longint                tmr_expected = 0;
  longint                upset_check_tick = -1;
  int                    upset_positions       [          $];
  logic                  upset_voted           [          $];

  // Functional coverage, sampled from the received stream and the model
  int                    cov_kind = 0;
  int                    cov_lanes = 0;
  int                    cov_windows = 0;
  int                    cov_hit_epochs = 0;
  int                    cov_overflow = 0;
  int                    cov_truncated = 0;
  int                    cov_run_reasons = 0;
  int                    cov_switch_refused = 0;
  int                    cov_access_refused = 0;
  int                    cov_reject_outcome = -1;
  int                    cov_reject_when = -1;
  int                    cov_rejected_runs = 0;
  int                    cov_two_slots = 0;
  int                    cov_hot_boundary = -1;
  int                    cov_hot_outcomes = 0;
  int                    cov_hot_access = -1;
  int                    cov_fine_code = -1;
  int                    cov_crossed = -1;
  int                    cov_offset_refused = -1;
  int                    cov_offset_bank = -1;
  int                    cov_offset_strip = -1;
  int                    cov_both_bits = -1;
  int                    cov_fine_switch = -1;
  int                    cov_stamp_tick = -1;

  covergroup cg_event;
    cp_mode: coverpoint cov_kind {
      bins validated = {KIND_VALIDATE};
      bins self_validation = {KIND_SELF};
      bins triggerless = {KIND_SLICE};
    }
    cp_lanes: coverpoint cov_lanes {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    cp_wrap: coverpoint cov_windows[0] {bins window_across_wrap = {1};}
    cp_first_edge: coverpoint cov_windows[1] {bins hit_on_first_tick = {1};}
    cp_last_edge: coverpoint cov_windows[2] {bins hit_on_last_tick = {1};}
    cp_same_tick: coverpoint cov_windows[3] {bins same_v_as_previous = {1};}
    cp_open_switch: coverpoint cov_windows[5:4] {bins claims_two_epochs = {2};}
    cp_hit_epochs: coverpoint cov_hit_epochs {bins hits_of_both_epochs = {3};}
    cp_full_buffer: coverpoint cov_overflow {
      bins double_column = {1, 3};
      bins strip_group = {2, 3};
    }
    cp_truncated: coverpoint cov_truncated {bins truncated = {1};}
  endgroup

  covergroup cg_refusal;
    cp_run_full: coverpoint cov_run_reasons[0] {bins table_full = {1};}
    cp_run_lost: coverpoint cov_run_reasons[1] {bins lost_on_line = {1};}
    cp_run_no_epoch: coverpoint cov_run_reasons[2] {bins no_epoch = {1};}
    cp_run_rejected: coverpoint cov_run_reasons[3] {bins rejected = {1};}
  endgroup

  covergroup cg_counters;
    cp_switch_refused: coverpoint cov_switch_refused {bins refused_switch = {1};}
    cp_access_refused: coverpoint cov_access_refused {bins refused_access = {1};}
  endgroup

  // Outcomes, their timing, runs and doubled tags as the checker resolved them
  covergroup cg_reject;
    cp_outcome: coverpoint cov_reject_outcome {
      bins taken = {0};
      bins late = {1};
      bins unmatched = {2};
    }
    cp_when: coverpoint cov_reject_when {
      bins before_ready = {0};
      bins taken_after_ready = {1};
      bins late_after_ready = {2};
    }
    cp_runs: coverpoint cov_rejected_runs {bins rejected_then_own_runs = {1};}
    cp_two_slots: coverpoint cov_two_slots {bins tag_in_two_slots = {1};}
  endgroup

  // Hot pixels: hits on either side of an interval clear, outcomes from the
  // counters and the model, and hot-bank accesses as the ports show them
  covergroup cg_hot;
    cp_boundary: coverpoint cov_hot_boundary {
      bins hit_before_boundary = {0};
      bins hit_on_boundary = {1};
      bins hit_before_restart = {2};
      bins hit_on_restart = {3};
    }
    cp_set: coverpoint cov_hot_outcomes[0] {bins hot_set = {1};}
    cp_discard: coverpoint cov_hot_outcomes[1] {bins hot_discard = {1};}
    cp_old_epoch: coverpoint cov_hot_outcomes[2] {bins old_epoch_discard = {1};}
    cp_set_wins_clear: coverpoint cov_hot_outcomes[3] {bins clear_left_hot = {1};}
    cp_access: coverpoint cov_hot_access {
      bins nonzero_read = {0};
      bins strip_group_read = {1};
      bins strip_group_write = {2};
    }
  endgroup

  // Fine time: pixel words, corrections across a tick, offset accesses and
  // FINE_EN at switches, as the ports and the line show them
  covergroup cg_fine;
    cp_fine_code: coverpoint cov_fine_code {
      bins zero = {0};
      bins fifteen = {15};
    }
    cp_crossed: coverpoint cov_crossed {bins corrected_across_tick = {1};}
    cp_offset_refused: coverpoint cov_offset_refused {bins refused_while_locked = {1};}
    cp_offset_read: coverpoint cov_offset_bank {
      bins bank_0 = {0};
      bins bank_1 = {1};
    }
    cp_strip_group: coverpoint cov_offset_strip {
      bins offset_read = {0};
      bins offset_write = {1};
    }
    cp_both_bits: coverpoint cov_both_bits {
      bins read = {0};
      bins write = {1};
    }
    cp_fine_en_switch: coverpoint cov_fine_switch {
      bins turned_off = {0};
      bins turned_on = {1};
    }
    cp_stamp_tick: coverpoint cov_stamp_tick {
      bins accepted_in_stamp_tick = {0};
      bins corrected_past_acceptance = {1};
    }
  endgroup

  cg_event               event_cov = new;
  cg_refusal             refusal_cov = new;
  cg_counters            counter_cov = new;
  cg_reject              reject_cov = new;
  cg_hot                 hot_cov = new;
  cg_fine                fine_cov = new;

  // Reject outcomes that the stimulus expects, each checked against the
  // service frames at the end: taken, late, unmatched (global counters 13
  // to 15), their sum, and the rejected Run words in the stream
  localparam int RejectTaken = 0;
  localparam int RejectLate = 1;
  localparam int RejectUnmatched = 2;
  localparam int RejectApplied = 3;
  localparam int RejectedRuns = 4;
  localparam int RejectChecks = 5;
  longint                reject_least          [RejectChecks] = '{default: -1};
  longint                reject_most           [RejectChecks] = '{default: -1};
  longint                rejected_runs = 0;
  longint                last_take = -1;

  // Monitor counts that the stimulus expects at the end, by counter index as
  // in svc_sum (expect_global_<n> and expect_source_<source>_<counter>)
  longint                counter_least         [   int];
  longint                counter_most          [   int];

  // Hot pixels
  // Register reads in line order with the MASK_ADDR they saw, so every
  // reply can be matched to its read, the HOT_LIMIT and HOT_INTERVAL writes
  // and the interval runs they give in the current segment, and what the
  // stimulus expects: pixels that turn hot (HOT records) and hot-bank reads
  // with their replies (HR records).
  localparam int RegHotLimit = 'h07;
  localparam int RegMaskAddr = 'h08;
  localparam int RegMaskData = 'h09;
  localparam int RegHotInterval = 'h0d;
  localparam int MaskAddrHot = 'h40;
  localparam int MaxHotPixels = 16;
  localparam int HotCasesOldEpoch = 2;
  localparam int HotCasesSetWinsClear = 3;
  line_read_t            line_reads            [          $];
  int                    line_read_next = 0;
  string                 line_reads_broken = "";
  hot_write_t            hot_writes            [          $];
  hot_restart_t          hot_restarts          [          $];
  longint                hot_strip_writes      [          $];
  int                    hot_strip_write_next = 0;
  hot_pixel_t            hot_pixels            [          $];
  longint                hot_accepts           [MaxHotPixels] [$];
  longint                hot_seen              [MaxHotPixels] = '{default: -1};
  int                    hot_read_bits         [   longint];
  bit                    hot_read_answered     [   longint];
  longint                hot_shown_n           [          $];
  int                    hot_shown_pixel       [          $];
  bit                    hot_shown_set         [          $];
  int                    hot_cases = 0;
  bit                    model_started = 0;
  string                 hot_result = "";

  // Fine time
  // The last few hits accepted on each pixel, so a pixel word can be paired
  // with its raw time, and the mask-bus writes, switches and epoch toggles
  // of the line and time_bus, for the cover points
  localparam int RegFineEnActive = 'h28;
  localparam int MaskAddrOffset = 'h20;
  localparam int MaskAddrBits = MaskAddrHot | MaskAddrOffset;
  localparam int AcceptedPerPixel = 4;
  localparam int MaxCorrection = 128;
  localparam longint LockLead = 4;
  localparam int FineCode = 0;
  localparam int FineCrossed = 1;
  localparam int FineRefused = 2;
  localparam int FineBank = 3;
  localparam int FineStrip = 4;
  localparam int FineBothBits = 5;
  localparam int FineSwitch = 6;
  localparam int FineStampTick = 7;
  accepted_hit_t         pixel_accepts         [   int][$];
  mask_access_t          offset_writes         [          $];
  int                    offset_write_next = 0;
  switch_cmd_t           switch_cmds           [          $];
  longint                toggle_cycles         [          $];
  int                    fine_en_shown         [   longint];

  // Hang watchdog
  longint                units_expected = 0;
  longint                units_received = 0;
  longint                last_word_cycle = 0;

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
    frames[tick] = frame;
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

  function automatic string reject_name(int check);
    case (check)
      RejectTaken: return "taken";
      RejectLate: return "late";
      RejectUnmatched: return "unmatched";
      RejectApplied: return "applied";
      default: return "rejected_runs";
    endcase
  endfunction

  // expect_<name> N or expect_<name> least:most
  function automatic bit expected_rejects(string name, string value);
    longint least;
    longint most;
    for (int i = 0; i < RejectChecks; i++) begin
      if (name != {"expect_", reject_name(i)}) continue;
      if ($sscanf(value, "%d:%d", least, most) == 2) begin
        reject_least[i] = least;
        reject_most[i]  = most;
      end else begin
        reject_least[i] = number(value);
        reject_most[i]  = reject_least[i];
      end
      return 1;
    end
    return 0;
  endfunction

  // expect_global_<n> or expect_source_<source>_<counter>, N or least:most
  function automatic bit expected_counter(string name, string value);
    string rest;
    int index;
    int split_at;
    int counter;
    longint least;
    longint most;
    if (name.len() <= 14) return 0;
    rest = name.substr(14, name.len() - 1);
    case (name.substr(0, 13))
      "expect_global_": begin
        index = GlobalCounterBase + int'(number(rest));
        if (index >= NumCounters) return 0;
      end
      "expect_source_": begin
        split_at = -1;
        for (int i = 0; i < rest.len(); i++) if (rest[i] == "_") split_at = i;
        if (split_at < 1 || split_at == rest.len() - 1) return 0;
        counter = int'(number(rest.substr(split_at + 1, rest.len() - 1)));
        index = int'(number(rest.substr(0, split_at - 1))) * 4 + counter;
        if (counter > 3 || index >= GlobalCounterBase) return 0;
      end
      default: return 0;
    endcase
    if ($sscanf(value, "%d:%d", least, most) != 2) begin
      least = number(value);
      most  = least;
    end
    counter_least[index] = least;
    counter_most[index]  = most;
    return 1;
  endfunction

  function automatic void read_stimulus();
    int fd;
    int line_number;
    string line;
    string tokens[$];
    int value;
    particle_t item;
    line_cmd_t commands[$];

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
              "reg_track": reg_track = number(tokens[2]) != 0;
              "hang_limit": hang_limit = number(tokens[2]);
              "strobe_stop": strobe_stop = number(tokens[2]);
              "strobe_resume": strobe_resume = number(tokens[2]);
              "expect_hang": expect_hang = number(tokens[2]) != 0;
              "min_validations": min_validations = int'(number(tokens[2]));
              "loss_limit_ppm": loss_limit_ppm = int'(number(tokens[2]));
              "latency_limit": latency_limit = int'(number(tokens[2]));
              "svc_after_events": svc_after_events = int'(number(tokens[2]));
              "frame_first": frame_first = number(tokens[2]) != 0;
              default:
              if (!expected_rejects(tokens[1], tokens[2]) && !expected_counter(tokens[1], tokens[2]))
                fail($sformatf("%s line %0d: unknown setting %s", stim_file, line_number, tokens[1]));
            endcase
        end
        "P", "S": begin
          // Only pixels carry a fine code
          if (tokens.size() < 5 || tokens.size() > (tokens[0] == "P" ? 7 : 6)) begin
            fail($sformatf("%s line %0d: bad particle", stim_file, line_number));
            break;
          end
          item.tick = number(tokens[1]);
          item.seq = fe_seq++;
          item.source = int'(number(tokens[2]));
          item.index = int'(number(tokens[3]));
          item.tot = int'(number(tokens[4]));
          item.extra = tokens.size() >= 6 ? int'(number(tokens[5])) : 0;
          item.fine = tokens.size() == 7 ? int'(number(tokens[6])) : 0;
          if (item.fine < 0 || item.fine > 15) begin
            fail($sformatf("%s line %0d: fine code %0d is not 0 to 15", stim_file, line_number, item.fine));
            break;
          end

          // ToT plus extra of -2 offers a pixel in the cycle of its stamp
          if (item.tot + 2 + item.extra < (tokens[0] == "P" ? 0 : 1)) begin
            fail($sformatf("%s line %0d: offered %0d cycles after its stamp", stim_file, line_number,
                           item.tot + 2 + item.extra));
            break;
          end
          if (tokens[0] == "P" && item.tot + 2 + item.extra == 0) live_pixels.push_back(item);
          else if (tokens[0] == "P") pixels.push_back(item);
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
        "U": begin
          if (tokens.size() != 4 || number(tokens[2]) > 2 || number(tokens[3]) >= longint'(CfgW))
            fail($sformatf("%s line %0d: bad upset", stim_file, line_number));
          upsets.push_back('{tick: number(tokens[1]), copy: int'(number(tokens[2])),
                           position: int'(number(tokens[3]))});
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
        "HOT": begin
          if (tokens.size() != 4 || number(tokens[1]) >= longint'(NUM_DC) || number(tokens[2]) > 255 ||
              hot_pixels.size() == MaxHotPixels)
            fail($sformatf("%s line %0d: bad hot pixel", stim_file, line_number));
          else
            hot_pixels.push_back('{dc: int'(number(tokens[1])), addr: int'(number(tokens[2])),
                                 interval: int'(number(tokens[3]))});
        end
        "HR": begin
          if (tokens.size() != 3 || $sscanf(tokens[2], "%h", value) != 1)
            fail($sformatf("%s line %0d: bad hot-bank read", stim_file, line_number));
          else hot_read_bits[number(tokens[1])] = value & 'hffff;
        end
        "STALL": begin
          if (tokens.size() != 3 || number(tokens[2]) <= number(tokens[1]) ||
              (spell_until.size() > 0 && number(tokens[1]) < spell_until[$]))
            fail($sformatf("%s line %0d: bad strobe stall", stim_file, line_number));
          else begin
            spell_from.push_back(number(tokens[1]));
            spell_until.push_back(number(tokens[2]));
          end
        end
        default:
        fail($sformatf("%s line %0d: unknown record %s", stim_file, line_number, tokens[0]));
      endcase
      if (finished) break;
    end
    $fclose(fd);
    if (end_tick < 0) fail($sformatf("%s: no END record", stim_file));

    pixels.sort with (item.tick * 64'd16777216 + item.seq);
    live_pixels.sort with (item.tick * 64'd16777216 + item.seq);
    strips.sort with (item.tick * 64'd16777216 + item.seq);
    resets.sort with (item.tick);
    upsets.sort with (item.tick);
    decode_frames(commands);
    if (reg_track) decode_register_commands(commands);
    decode_line_commands(commands);
    check_hot_records();
  endfunction

  // Reads, MASK_ADDR and the hot-pixel registers from the F records. A reset
  // clears MASK_ADDR.
  function automatic void decode_line_commands(const ref line_cmd_t commands[$]);
    int mask_addr;
    int reset_index;
    mask_addr = 0;
    reset_index = 0;
    foreach (commands[i]) begin
      longint tick;
      longint n;
      int addr;
      int data;
      tick = commands[i].tick;
      n    = tick + longint'(FRAME_W) - 1 + DecodeDelay;
      addr = commands[i].addr;
      data = commands[i].data;
      while (reset_index < resets.size() && resets[reset_index].tick <= tick) begin
        mask_addr = 0;
        reset_index++;
      end
      if (commands[i].read) begin
        line_reads.push_back('{tick: tick, n: n, addr: addr, mask_addr: mask_addr});
        continue;
      end
      if (addr == RegMaskAddr) mask_addr = data;
      if (addr == RegHotLimit || addr == RegHotInterval)
        hot_writes.push_back('{n: n, addr: addr, data: data});
      if (addr == LineSwitch) switch_cmds.push_back('{n: n, at: ts_t'(data)});
      if (addr == RegMaskData && (mask_addr & MaskAddrOffset) != 0)
        offset_writes.push_back('{n: n, mask_addr: mask_addr, write: 1'b1});
      if (addr == RegMaskData && (mask_addr & MaskAddrBits) == MaskAddrHot &&
          (mask_addr >> 8 & 'h7f) >= int'(NUM_DC_MAX) &&
          (mask_addr >> 8 & 'h7f) < int'(NUM_DC_MAX + NUM_SG))
        hot_strip_writes.push_back(n);
    end
  endfunction

  // Every HR record names a hot-bank MASK_DATA read on the line, and HOT
  // records need one segment, since the testbench follows their counts
  // through it
  function automatic void check_hot_records();
    foreach (hot_read_bits[tick]) begin
      bit found;
      found = 0;
      foreach (line_reads[i])
      if (line_reads[i].tick == tick && line_reads[i].addr == RegMaskData &&
          (line_reads[i].mask_addr & MaskAddrBits) == MaskAddrHot)
        found = 1;
      if (!found) fail($sformatf("%s: HR record at tick %0d names no hot-bank MASK_DATA read", stim_file, tick));
    end
    if (hot_pixels.size() > 0 && resets.size() > 0)
      fail($sformatf("%s: HOT records in a stimulus with resets", stim_file));
  endfunction

  // Register commands of a cleanly framed line, in order
  function automatic void decode_register_commands(const ref line_cmd_t commands[$]);
    int mon_sel;
    mon_sel = 0;
    foreach (commands[i]) begin
      longint done;
      int addr;
      int data;
      done = commands[i].tick + longint'(FRAME_W) - 1;
      addr = commands[i].addr;
      data = commands[i].data;
      if (commands[i].read) begin
        reg_reads.push_back('{tick: done, addr: addr, mon_sel: mon_sel});
        continue;
      end
      if (addr == 'h0a) mon_sel = data & 'h3ff;
      if (addr == 'h04) svc_writes.push_back('{tick: done, interval: data});
      if (addr == 'h05) begin
        defer_ticks.push_back(done);
        defer_values.push_back(data);
      end
      if (addr < LineSwitch) write_ticks[addr].push_back(done);
    end
  endfunction

  // Register writes, epoch switches and reads of the F records, each at the
  // tick of the frame that completes it. Only these frames are decoded, every
  // one of them as if the line were locked, so tests that track registers
  // keep lock throughout.
  function automatic void decode_frames(ref line_cmd_t commands[$]);
    int open_addr;
    int data_count;
    int data;
    open_addr = -1;
    data_count = 0;
    data = 0;
    foreach (frames[tick]) begin
      logic [FRAME_W-1:0] frame;
      logic [2:0] opcode;
      int payload;
      frame   = frames[tick];
      opcode  = frame[14:12];
      payload = int'(frame[11:4]);
      if (!frame_crc_ok(frame) || frame[FRAME_W-1] || opcode != OP_DATA) begin
        open_addr  = -1;
        data_count = 0;
      end
      if (!frame_crc_ok(frame) || frame[FRAME_W-1]) continue;
      case (opcode)
        OP_REG_WRITE: open_addr = payload;
        OP_EPOCH_SWITCH: open_addr = LineSwitch;
        OP_REG_READ: commands.push_back('{tick: tick, read: 1'b1, addr: payload, data: 0});
        OP_DATA:
        if (open_addr >= 0) begin
          data = (data << 8 | payload) & 'hffff;
          data_count++;
          if (data_count == 2) begin
            commands.push_back('{tick: tick, read: 1'b0, addr: open_addr, data: data});
            open_addr  = -1;
            data_count = 0;
          end
        end
        default: ;
      endcase
    end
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

  // Configuration upsets
  // An upset is deposited between two edges, so the vote at the next edge
  // sees the copies disagree, and the copies are checked one cycle later.
  always @(negedge clk) begin
    if (!finished && cycle == upset_check_tick) check_upsets();
    if (!finished && upset_next < upsets.size() && upsets[upset_next].tick == cycle) apply_upsets();
  end

  // Configuration copies
  // The netlist build takes these two functions from mel_netlist_copies.svh,
  // because a synthesized copy can only be reached through its flop's name.
`ifdef MEL_NETLIST
  `include "mel_netlist_copies.svh"
`else
  function automatic logic copy_bit(int copy, int position);
    return dut.u_config.u_tmr.copy_q[copy][position];
  endfunction

  function automatic void flip_copy_bit(int copy, int position);
    dut.u_config.u_tmr.copy_q[copy][position] = ~dut.u_config.u_tmr.copy_q[copy][position];
  endfunction
`endif

  function automatic void apply_upsets();
    upset_positions.delete();
    upset_voted.delete();
    while (upset_next < upsets.size() && upsets[upset_next].tick == cycle) begin
      int position;
      position = upsets[upset_next].position;
      flip_copy_bit(upsets[upset_next].copy, position);
      if (!(position inside {upset_positions})) upset_positions.push_back(position);
      upset_next++;
    end
    foreach (upset_positions[i]) begin
      int ones;
      ones = 0;
      for (int copy = 0; copy < 3; copy++) ones += int'(copy_bit(copy, upset_positions[i]));
      upset_voted.push_back(ones >= 2);
      if (ones != 0 && ones != 3) tmr_expected++;
    end
    upset_check_tick = cycle + 1;
  endfunction

  function automatic void check_upsets();
    foreach (upset_positions[i])
    for (int copy = 0; copy < 3; copy++)
    if (copy_bit(copy, upset_positions[i]) != upset_voted[i])
      fail($sformatf(
           "configuration copy %0d bit %0d is %b after the vote, majority was %b",
           copy,
           upset_positions[i],
           copy_bit(
               copy, upset_positions[i]
           ),
           upset_voted[i]
           ));
  endfunction

  // Copies of upset i's bit flipped in its cycle, or zero when an earlier
  // upset of the list already stands for that bit and cycle
  function automatic int upset_copies(int i);
    int copies;
    copies = 0;
    foreach (upsets[j])
    if (upsets[j].tick == upsets[i].tick && upsets[j].position == upsets[i].position) begin
      if (j < i) return 0;
      copies++;
    end
    return copies;
  endfunction

  // Corrections the testbench caused before a tick
  // Every bit position flipped in one or two copies in a cycle counts once.
  function automatic longint upsets_before(longint tick);
    longint count;
    count = 0;
    foreach (upsets[i]) begin
      int copies;
      if (upsets[i].tick >= tick) break;
      copies = upset_copies(i);
      if (copies > 0 && copies < 3) count++;
    end
    return count;
  endfunction

  // Register bits that a double upset of a global field left flipped at a read
  function automatic int upset_deviation(int addr, longint tick);
    // Global fields from the low end of the struct
    int field_widths[7] = '{HOT_INTERVAL_W, HOT_LIMIT_W, L2_HOLD_W, 16, 16, COMP_W, COMP_W};
    int field_addrs[7] = '{RegHotInterval, RegHotLimit, 'h06, 'h05, 'h04, 'h03, 'h02};
    int deviation;
    deviation = 0;
    foreach (upsets[i]) begin
      int field_bit;
      int field_addr;
      bit rewritten;
      if (upsets[i].tick >= tick || upsets[i].position < GlobalFieldBase) continue;

      // Two copies of one bit in one cycle, counted once
      if (upset_copies(i) != 2) continue;

      field_bit  = upsets[i].position - GlobalFieldBase;
      field_addr = -1;
      foreach (field_widths[f]) begin
        if (field_bit < field_widths[f]) begin
          field_addr = field_addrs[f];
          break;
        end
        field_bit -= field_widths[f];
      end
      if (field_addr != addr) continue;

      rewritten = 0;
      if (write_ticks.exists(addr))
        foreach (write_ticks[addr][w])
        if (write_ticks[addr][w] > upsets[i].tick && write_ticks[addr][w] < tick) rewritten = 1;
      if (!rewritten) deviation ^= 1 << field_bit;
    end
    return deviation;
  endfunction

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
    if (time_bus[TS_W] != last_time_bus[TS_W]) epoch_toggled(time_bus[TS_W-1:0]);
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
      check_replies(1);
      if (model_started) hot_cases |= mel_tb_hot_cases();
      model_started = 1;
      mel_model_reset(int'(NUM_DC), int'(NUM_SG));
      hot_segment_start();
      toggle_cycles.delete();
      fine_en_shown.delete();
      rx.reset();
      col_accepted = '0;
      in_event = 0;
      rejected_runs = 0;
      last_take = -1;
      foreach (svc_sum[i]) svc_sum[i] = 0;
      svc_received.delete();
      while (reg_reads.size() > 0 && reg_reads[0].tick < k) void'(reg_reads.pop_front());
      svc_next_group  = 0;
      svc_words_left  = 0;
      dump_frames     = 0;
      units_expected  = 0;
      units_received  = 0;
      last_word_cycle = k;
      plan_service_build();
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
        hits_accepted++;
        if (!running) fail($sformatf("column %0d accepted a hit in reset", dc));
        mel_model_hit(k, dc, int'(col_hit[dc].addr), int'(col_hit[dc].epoch_idx),
                      int'(col_hit[dc].t), int'(col_hit[dc].tot), int'(col_hit[dc].fine));
        pixel_accepted(dc, col_hit[dc]);
        if (running) hot_hit(dc, int'(col_hit[dc].addr), k);
      end
    end
    while (hot_strip_write_next < hot_strip_writes.size() &&
           hot_strip_writes[hot_strip_write_next] <= k) begin
      if (running && hot_strip_writes[hot_strip_write_next] >= seg_origin) sample_hot(-1, 0, 2);
      hot_strip_write_next++;
    end
    while (offset_write_next < offset_writes.size() && offset_writes[offset_write_next].n <= k) begin
      if (running && offset_writes[offset_write_next].n >= seg_origin)
        offset_write_seen(offset_writes[offset_write_next].mask_addr);
      offset_write_next++;
    end
    for (int g = 0; g < NUM_SG; g++) begin
      if (strip_valid[g] && strip_ready[g]) begin
        hits_accepted++;
        if (!running) fail($sformatf("strip group %0d accepted a hit in reset", g));
        mel_model_hit(k, int'(NUM_DC_MAX) + g, int'(strip_hit[g].strip),
                      int'(strip_hit[g].epoch_idx), int'(strip_hit[g].t), int'(strip_hit[g].tot), 0);
      end
    end

    // Command line and prompt bits, and time_bus against the model, which
    // also learns from it whether a request near a release was taken
    if (running) begin
      int bus_expected;
      bus_expected = mel_model_time_bus_seen(k, int'(time_bus));
      if (bus_expected != int'(time_bus))
        fail($sformatf("time_bus %h at tick %0d, model expects %h", time_bus, k - seg_origin,
                       bus_expected[TS_W:0]));
      mel_model_cmd_bit(k, int'(cmd_serial));
      for (int g = 0; g < NUM_SG; g++)
      if (strip_prompt[g] != '0) mel_model_prompt(k, g, int'(strip_prompt[g]));
      mel_model_advance(k);
      mel_check_placements();
    end

    // Particles of this cycle capture the time bus
    if (live_waiting > 0) stamp_waiting_live(k);
    while (pixel_next < pixels.size() && pixels[pixel_next].tick <= k) begin
      capture(pixels[pixel_next], 0);
      pixel_next++;
    end

    // Live hits queue a cycle ahead so they can be driven in their stamp cycle
    while (live_next < live_pixels.size() && live_pixels[live_next].tick <= k + 1) begin
      capture(live_pixels[live_next], 0);
      live_next++;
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
    while (rx.words.size() > 0) receive(rx.words.pop_front(), k);

    // Hang watchdog on events, runs and register replies the model expects
    if (running) begin
      longint word;
      bit idle;
      idle = units_expected <= units_received;
      while (mel_model_next_word(
          word
      ) != 0)
      if (word[WORD_W-1-:4] inside {WT_HEADER, WT_RUN, WT_REG_READ}) units_expected++;
      if (idle) last_word_cycle = k;
      if (units_expected > units_received && k - last_word_cycle > hang_limit) begin
        if (expect_hang)
          finish_test(1, $sformatf("hang watchdog fired at tick %0d", k - seg_origin));
        else
          fail($sformatf(
               "hang: no output word for %0d cycles while the model expects %0d more events, runs or replies",
               k - last_word_cycle,
               units_expected - units_received
               ));
      end
    end

    // Model counts by the latest cycle the next service frame can be built
    if (svc_build_limit >= 0 && !svc_bound_taken && k >= svc_build_limit) begin
      mel_check_counter_bound();
      svc_bound_taken = 1;
    end

    // End of the test
    if (finished) return;
    if (k >= end_tick + drain) counter_dump(k);
    else if (k >= max_cycles) fail("watchdog: cycle limit reached");
  endfunction

  function automatic void capture(particle_t item, bit strip);
    fe_hit_t entry;
    entry.offer = item.tick + longint'(item.tot) + 2 + longint'(item.extra);
    entry.seq = item.seq;
    entry.index = item.index;
    entry.epoch_idx = time_bus[TS_W];
    entry.t = time_bus[TS_W-1:0];
    entry.tot = item.tot;
    entry.fine = fine_t'(item.fine);
    entry.live = entry.offer == item.tick;
    if (entry.live) live_waiting++;
    insert_by_offer(strip ? int'(NUM_DC) + item.source : item.source, entry);
    hits_captured++;
  endfunction

  // A live hit that found its bus busy in its stamp cycle keeps the time
  // that the bus showed then, as a front end that captured it would
  function automatic void stamp_waiting_live(longint k);
    for (int dc = 0; dc < int'(NUM_DC); dc++)
    for (int i = 0; i < fe_pending[dc].size(); i++)
    if (fe_pending[dc][i].live && fe_pending[dc][i].offer <= k) begin
      fe_pending[dc][i].epoch_idx = time_bus[TS_W];
      fe_pending[dc][i].t = time_bus[TS_W-1:0];
      fe_pending[dc][i].live = 0;
      live_waiting--;
    end
  endfunction

  // Hits with the same offer cycle keep their capture order. The queues are
  // reached by index, because Verilator 5.052 can drop the changes made
  // through a ref argument that names one queue of an array.
  function automatic void insert_by_offer(int bus, fe_hit_t entry);
    int position;
    position = fe_pending[bus].size();
    while (position > 0 && fe_pending[bus][position-1].offer > entry.offer) position--;
    fe_pending[bus].insert(position, entry);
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

  // Source number at an internal position of the service rotation
  function automatic int source_at(int position);
    return position < int'(NUM_DC) ? position : int'(NUM_DC_MAX) + position - int'(NUM_DC);
  endfunction

  function automatic int counter_of(int mon_sel);
    int source;
    if (mon_sel[9])
      return int'(mon_sel[4:0]) < NumGlobalCounters ? GlobalCounterBase + int'(mon_sel[4:0]) : -1;
    source = (mon_sel >> 2) & 'h7f;
    if (source >= int'(NUM_SRC_MAX)) return -1;
    return source * 4 + (mon_sel & 3);
  endfunction

  // Service frames: format, rotation and the sum of every reported counter
  function automatic void service_word(rx_word_t item);
    word_t word;
    int groups;
    int sources;
    int expected_words;
    word = item.word;
    groups = (int'(NUM_DC + NUM_SG) + int'(SVC_GROUP_SOURCES) - 1) / int'(SVC_GROUP_SOURCES);
    if (word[WORD_W-1-:4] == WT_SVC_HEAD) begin
      if (in_event) fail("service frame inside an event");
      svc_group = int'(word[43:40]);
      if (svc_group != svc_next_group)
        fail($sformatf("service frame of group %0d, expected group %0d", svc_group, svc_next_group
             ));
      if (svc_group == 15) expected_words = GlobalFrameWords;
      else begin
        sources = int'(NUM_DC + NUM_SG) - svc_group * 8;
        if (sources > 8) sources = 8;
        expected_words = (96 * sources + 43) / 44;
      end
      if (int'(word[39:32]) != expected_words)
        fail($sformatf(
             "service frame of group %0d has %0d data words, expected %0d",
             svc_group,
             word[39:32],
             expected_words
             ));
      svc_words_total = expected_words;
      svc_words_left = expected_words;
      svc_bits = '0;
      record_service_head(item);
      svc_next_group = svc_group == 15 ? 0 : svc_group == groups - 1 ? 15 : svc_group + 1;
      svc_frames++;
      return;
    end

    if (svc_words_left == 0) return;
    svc_bits[44*(svc_words_total-svc_words_left)+:44] = word[43:0];
    svc_words_left--;
    if (svc_words_left > 0) return;
    svc_received[svc_received.size()-1].last = cycle;
    for (int index = 0; index < 32; index++)
    svc_received[svc_received.size()-1].values[index] = longint'(svc_bits[24*index+:24]);
    if (svc_group == 15) begin
      for (int index = 0; index < NumGlobalCounters; index++)
      svc_sum[GlobalCounterBase+index] += longint'(svc_bits[24*index+:24]);
      if (svc_bits[24*16+:24] != 0 || svc_bits[24*17+:24] != 0)
        sample_hot(-1, int'(svc_bits[24*16+:24] != 0) | int'(svc_bits[24*17+:24] != 0) << 1, -1);
    end else begin
      for (int position = 0; position < 8; position++) begin
        int source;
        if (svc_group * 8 + position >= int'(NUM_DC + NUM_SG)) break;
        source = source_at(svc_group * 8 + position);
        for (int c = 0; c < 4; c++)
        svc_sum[source*4+c] += longint'(svc_bits[24*(4*position+c)+:24]);
      end
    end
    if (dump_snapshot >= 0 && cycle > dump_snapshot) begin
      dump_frames++;
      if (dump_frames > 2) dump_seen[svc_group] = 1;
    end
    check_counters(0);
    if (!finished && svc_bound_taken && svc_limit_frame == svc_received.size() - 1 &&
        mel_check_counter_bound_sums(svc_build_limit - seg_origin) != 0)
      fail($sformatf("service frame %0d: %s", svc_limit_frame, mel_check_message()));
    plan_service_build();
    check_replies(0);
  endfunction

  // Reported sums against the model, and the configuration corrections the
  // testbench caused, which the model does not know of
  function automatic void check_counters(bit final_check);
    for (int index = 0; index < NumCounters; index++) mel_check_counter_sum(index, svc_sum[index]);
    if (mel_check_counters(int'(final_check)) != 0) begin
      fail(mel_check_message());
      return;
    end
    if (svc_sum[TmrCounter] > tmr_expected || (final_check && svc_sum[TmrCounter] != tmr_expected))
      fail($sformatf(
           "global counter 12 reported %0d in service frames, %0d corrections expected",
           svc_sum[TmrCounter],
           tmr_expected
           ));
  endfunction

  // Reject outcomes against what the stimulus expects
  function automatic void check_rejects();
    longint seen[RejectChecks];
    seen[RejectTaken] = svc_sum[GlobalCounterBase+13];
    seen[RejectLate] = svc_sum[GlobalCounterBase+14];
    seen[RejectUnmatched] = svc_sum[GlobalCounterBase+15];
    seen[RejectApplied] = seen[RejectTaken] + seen[RejectLate] + seen[RejectUnmatched];
    seen[RejectedRuns] = rejected_runs;
    if (rejected_runs > seen[RejectTaken])
      fail($sformatf("%0d rejected Run words, but only %0d REJECTs taken in global counter 13",
                     rejected_runs, seen[RejectTaken]));
    for (int i = 0; i < RejectChecks && !finished; i++)
    if (reject_least[i] >= 0 && (seen[i] < reject_least[i] || seen[i] > reject_most[i]))
      fail($sformatf("REJECTs %s: %0d, the stimulus expects %0d to %0d", reject_name(i), seen[i],
                     reject_least[i], reject_most[i]));
  endfunction

  // Counts the stimulus expects, against the service frames
  function automatic void check_expected_counters();
    foreach (counter_least[index])
    if (svc_sum[index] < counter_least[index] || svc_sum[index] > counter_most[index]) begin
      fail($sformatf("%s reported %0d in service frames, the stimulus expects %0d to %0d",
                     index >= GlobalCounterBase ?
                     $sformatf("global counter %0d", index - GlobalCounterBase) :
                     $sformatf("counter %0d of source %0d", index % 4, index / 4),
                     svc_sum[index], counter_least[index], counter_most[index]));
      return;
    end
  endfunction

  // Counter readout
  // After the drain every counter is read out by service frames: SYNC frames
  // on the grid of the stimulus line, a write of SVC_INTERVAL, and one full
  // rotation. The first two frames after the write can hold counts captured
  // before it, so the rotation is taken after them.
  function automatic logic [FRAME_W-1:0] command_frame(logic [2:0] opcode, logic [7:0] payload);
    logic [FRAME_W-CRC_W-1:0] upper;
    upper = {1'b0, opcode, payload};
    return {upper, crc4(upper)};
  endfunction

  function automatic void start_counter_dump(longint k);
    longint last_frame;
    longint tick;
    dump_started = 1;
    if (strobe_stop >= 0 && strobe_resume < 0) begin
      counter_result = " counters=not_compared(strobes_stopped)";
      finish_run();
      return;
    end
    if (frames.last(last_frame) == 0) begin
      fail("counter readout: no command frame to align to");
      return;
    end
    tick = last_frame + longint'(FRAME_W) * ((k + 2 - last_frame + longint'(FRAME_W) - 1) / longint'(FRAME_W));
    for (int i = 0; i < DumpSyncs; i++) begin
      insert_frame(tick, command_frame(OP_SYNC, SYNC_PAYLOAD));
      tick += longint'(FRAME_W);
    end
    insert_frame(tick, command_frame(OP_REG_WRITE, 8'h04));
    insert_frame(tick + longint'(FRAME_W), command_frame(OP_DATA, 8'(DumpInterval >> 8)));
    insert_frame(tick + 2 * longint'(FRAME_W), command_frame(OP_DATA, 8'(DumpInterval)));
    svc_writes.push_back('{tick: tick + 3 * longint'(FRAME_W) - 1, interval: DumpInterval});
    dump_snapshot = tick + 3 * longint'(FRAME_W) + 8;
    if (svc_build_limit < 0 && svc_limit_frame == svc_received.size()) plan_service_build();
    foreach (dump_seen[g]) dump_seen[g] = 0;
  endfunction

  function automatic void counter_dump(longint k);
    int groups;
    bit complete;
    if (!dump_started) start_counter_dump(k);
    if (finished) return;
    if (k == dump_snapshot) mel_check_counter_snapshot();
    groups = (int'(NUM_DC + NUM_SG) + int'(SVC_GROUP_SOURCES) - 1) / int'(SVC_GROUP_SOURCES);
    complete = dump_seen[15] && svc_words_left == 0;
    for (int g = 0; g < groups; g++) complete &= dump_seen[g];
    if (complete) begin
      check_counters(1);
      if (finished) return;
      check_rejects();
      if (finished) return;
      check_expected_counters();
      if (finished) return;
      check_hot_pixels();
      if (finished) return;
      hot_cases |= mel_tb_hot_cases();
      sample_hot(-1, hot_cases & (1 << HotCasesOldEpoch | 1 << HotCasesSetWinsClear), -1);
      cov_switch_refused = int'(svc_sum[GlobalCounterBase+10] > 0);
      cov_access_refused = int'(svc_sum[GlobalCounterBase+11] > 0);
      counter_cov.sample();
      sample_reject_outcomes();
      counter_result = " counters=compared";
      finish_run();
    end else if (k > dump_snapshot + DumpLimit) begin
      fail($sformatf("counter readout: no full rotation of service frames within %0d cycles", DumpLimit));
    end
  endfunction

  // Service frame schedule
  // A write carried out in cycle n sets the interval from cycle n + 1 on.
  // Only a write that turns the frames on restarts the count, at n. After
  // any other the next due time comes once the cycles since the last one
  // reach the new interval, in cycle n + 1 at the earliest.
  // Frame j of a segment falls due at the j-th due time, or later when due
  // times merged. The first frame, and every frame whose predecessor had
  // left the lanes by its due time, is built exactly one cycle after it
  // falls due.

  // Due times under each SVC_INTERVAL write, every interval from first and
  // before stop, and the due times found so far. Both are rebuilt when a
  // write is added or a new segment starts.
  typedef struct {
    longint first;
    longint interval;
    longint stop;
  } svc_segment_t;

  svc_segment_t svc_segments             [$];
  longint       svc_due_times            [$];
  longint       svc_schedule_origin = -1;
  int           svc_schedule_writes = -1;

  function automatic void svc_schedule_update();
    longint last;
    longint previous;
    if (svc_schedule_origin == seg_origin && svc_schedule_writes == svc_writes.size()) return;
    svc_schedule_origin = seg_origin;
    svc_schedule_writes = svc_writes.size();
    svc_segments.delete();
    svc_due_times.delete();
    last = -1;
    previous = 0;
    foreach (svc_writes[i]) begin
      svc_segment_t segment;
      longint n;
      n = svc_writes[i].tick + DecodeDelay;
      if (n < seg_origin) continue;
      segment.interval = longint'(svc_writes[i].interval);
      segment.stop = i + 1 < svc_writes.size() ? svc_writes[i+1].tick + DecodeDelay + 1 : Never;
      if (segment.interval == 0) begin
        previous = 0;
        continue;
      end
      if (previous == 0) last = n;
      segment.first = last + segment.interval > n + 1 ? last + segment.interval : n + 1;
      if (segment.first < segment.stop)
        last = segment.first +
            (segment.stop - 1 - segment.first) / segment.interval * segment.interval;
      previous = segment.interval;
      svc_segments.push_back(segment);
    end
  endfunction

  // First due time at or after a cycle
  function automatic longint svc_due_from(longint from);
    svc_schedule_update();
    foreach (svc_segments[i]) begin
      svc_segment_t segment;
      longint due;
      segment = svc_segments[i];
      due = segment.first;
      if (due < from)
        due += (from - due + segment.interval - 1) / segment.interval * segment.interval;
      if (due < segment.stop) return due;
    end
    return -1;
  endfunction

  function automatic longint svc_due(int j);
    svc_schedule_update();
    while (svc_due_times.size() <= j) begin
      longint due;
      if (svc_due_times.size() == 0) due = svc_due_from(seg_origin);
      else if (svc_due_times[$] < 0) return -1;
      else due = svc_due_from(svc_due_times[$] + 1);
      svc_due_times.push_back(due);
    end
    return svc_due_times[j];
  endfunction

  // Latest cycle in which the next frame can be built
  // A due time at or after the cycle before the previous head arrived came
  // after that frame was built, so it makes the next frame, which is built
  // one cycle after it or right after the previous last word was accepted.
  // The receiver sees that word only after the framer took it.
  function automatic void plan_service_build();
    int j;
    longint due;
    j = svc_received.size();
    svc_limit_frame = j;
    svc_bound_taken = 0;
    svc_build_limit = -1;
    if (!reg_track) return;
    if (j == 0) begin
      due = svc_due(0);
      if (due >= 0) svc_build_limit = due + 1;
      return;
    end
    if (svc_received[j-1].last < 0) return;
    due = svc_due_from(svc_received[j-1].head - 1);
    if (due >= 0)
      svc_build_limit = due + 1 > svc_received[j-1].last ? due + 1 : svc_received[j-1].last;
  endfunction

  // Smallest and largest SVC_MAX_DEFER in force between two cycles
  function automatic void defer_limits(longint from, longint to, output int least, output int most);
    int value;
    value = SvcMaxDeferReset;
    least = -1;
    most  = -1;
    foreach (defer_ticks[i]) begin
      longint effect;
      effect = defer_ticks[i] + DecodeDelay + 1;
      if (effect < seg_origin) continue;
      if (effect > to) break;
      if (effect <= from) begin
        value = defer_values[i];
        continue;
      end
      if (least < 0) begin
        least = value;
        most  = value;
      end
      if (defer_values[i] < least) least = defer_values[i];
      if (defer_values[i] > most) most = defer_values[i];
    end
    if (least < 0) begin
      least = value;
      most  = value;
    end
  endfunction

  // A frame built in cycle b is offered from b + 1 and overdue from b + 2 + SVC_MAX_DEFER
  function automatic longint overdue_from(longint built, int defer);
    return defer == DeferNever ? Never : built + 2 + longint'(defer);
  endfunction

  // An overdue frame goes at the next boundary
  // Called when a header arrives while the next frame has not. The framer
  // took the header no earlier than take_first, and the frame was built by
  // svc_build_limit.
  function automatic void check_frame_not_passed(rx_word_t item);
    int least;
    int most;
    longint overdue;
    if (!reg_track || exact == 0 || svc_build_limit < 0 || item.take_first < 0 ||
        svc_limit_frame != svc_received.size())
      return;
    defer_limits(svc_build_limit, item.take_first, least, most);
    overdue = overdue_from(svc_build_limit, most);
    if (item.take_first >= overdue)
      fail($sformatf(
           "service frame %0d, built by cycle %0d and overdue from cycle %0d under SVC_MAX_DEFER %0d, waited behind an event whose header was taken after cycle %0d",
           svc_limit_frame,
           svc_build_limit - seg_origin,
           overdue - seg_origin,
           most,
           item.take_first - 1 - seg_origin
           ));
  endfunction

  // A frame that is not overdue yields to every waiting event
  // Called when a frame's head arrives. The frame was built no earlier than
  // one cycle after its due time, and the next slot still to arrive waits
  // from next_wait, so the frame must not have been taken from then on
  // unless it was overdue.
  // With frame_first the frame counts as taken no earlier than it was
  // offered, one cycle after its earliest build cycle.
  function automatic void check_frame_yields(rx_word_t item);
    longint due;
    longint built;
    longint next_wait;
    longint overdue;
    longint taken_from;
    int least;
    int most;
    if (!reg_track || exact == 0 || item.take_first < 0) return;
    due = svc_due(svc_received.size());
    next_wait = mel_check_next_wait();
    if (due < 0 || next_wait < 0) return;
    next_wait += seg_origin;
    built = due + 1;
    defer_limits(built, item.take_last, least, most);
    overdue = overdue_from(built, least);
    taken_from = item.take_first;
    if (frame_first && taken_from < built + 1) taken_from = built + 1;
    if (taken_from >= next_wait && item.take_last < overdue)
      fail($sformatf(
           "service frame %0d was taken between cycles %0d and %0d, ahead of an event waiting from cycle %0d, and is not overdue before cycle %0d",
           svc_received.size(),
           taken_from - seg_origin,
           item.take_last - seg_origin,
           next_wait - seg_origin,
           overdue == Never ? -1 : overdue - seg_origin
           ));
  endfunction

  function automatic void record_service_head(rx_word_t item);
    svc_frame_t frame;
    longint due;
    frame.head = cycle;
    frame.last = -1;
    frame.group = svc_group;
    foreach (frame.values[i]) frame.values[i] = 0;
    if (reg_track) begin
      due = svc_due(svc_received.size());
      if (due < 0)
        fail($sformatf("service frame %0d arrived, but the SVC_INTERVAL writes make only %0d due",
                       svc_received.size(), svc_received.size()));
      else if (item.take_last < due + 2)
        fail($sformatf(
             "service frame %0d was taken by cycle %0d, but it fell due in cycle %0d and is offered from cycle %0d",
             svc_received.size(),
             item.take_last - seg_origin,
             due - seg_origin,
             due + 2 - seg_origin
             ));
      check_frame_yields(item);
    end
    if (svc_received.size() == 0 && event_sizes.size() < svc_after_events)
      fail($sformatf("the first service frame arrived after %0d events, not behind all %0d",
                     event_sizes.size(), svc_after_events));
    svc_received.push_back(frame);
  endfunction

  // What frame j reported for a counter
  function automatic longint frame_value(int j, int counter);
    int group;
    group = svc_received[j].group;
    if (group == 15)
      return counter >= GlobalCounterBase ? svc_received[j].values[counter-GlobalCounterBase] : 0;
    for (int position = 0; position < 8; position++)
    if (group * 8 + position < int'(NUM_DC + NUM_SG) &&
        source_at(group * 8 + position) == counter / 4)
      return svc_received[j].values[4*position+counter%4];
    return 0;
  endfunction

  // Counts of a counter that service frames built before cycle n took away.
  // A frame built in cycle n itself carries the value that a MON_DATA_LO read
  // in that cycle returns, so it is not taken away. A frame counts as built
  // before n when its head arrived by n, or when its build cycle is exact.
  // Frames still to come were built later, or merged, because the reply
  // waited for them.
  function automatic longint reported_before(int counter, longint n);
    longint sum;
    longint due;
    bit exact;
    sum   = 0;
    exact = 1;
    for (int j = 0; ; j++) begin
      if (j >= svc_received.size()) return sum;
      due = svc_due(j);
      if (j > 0 && (due < 0 || svc_received[j-1].last < 0 || svc_received[j-1].last > due))
        exact = 0;
      if (svc_received[j].head <= n || (exact && due + 1 < n)) begin
        sum += frame_value(j, counter);
      end else if (due >= 0 && due + 1 >= n) begin
        return sum;
      end else begin
        fail($sformatf(
             "cannot tell whether service frame %0d was built before the MON_DATA_LO read in cycle %0d",
             j,
             n - seg_origin
             ));
        return sum;
      end
    end
  endfunction

  // Register replies go to the checker in order. A MON_DATA_LO reply waits
  // until every service frame built before its read has arrived, which is
  // when the next frame to come cannot have fallen due before the read. At
  // the end of a segment every waiting reply is checked with what arrived.
  function automatic void check_replies(bit flush);
    while (replies.size() > 0 && !finished) begin
      word_t reply;
      word_t checked;
      if (!flush && reg_track && reg_reads.size() > 0 && reg_reads[0].addr == 'h0b) begin
        longint due;
        due = svc_due(svc_received.size());
        if (due >= 0 && due + 1 < reg_reads[0].tick + DecodeDelay) return;
      end
      reply   = replies.pop_front();
      checked = model_view_of_reply(reply);
      if (finished) return;
      if (mel_check_word(longint'(checked)) != 0) begin
        fail($sformatf("word %h: %s", reply, mel_check_message()));
        return;
      end
      words_checked++;
    end
  endfunction

  // A register reply as the model sees it
  // The model never clears a counter and knows nothing of upsets, so a
  // MON_DATA reply gets back what service frames reported and loses the
  // corrections the testbench caused. A double upset of a global field
  // flips the bits of its register until software rewrites it. MON_DATA_HI
  // comes from the snapshot of the last MON_DATA_LO read, so it is corrected
  // with that read's counter and adjustment, whatever MON_SEL holds now.
  function automatic word_t model_view_of_reply(word_t word);
    reg_read_t read;
    int counter;
    longint adjust;
    longint value;
    if (!reg_track) return word;
    if (reg_reads.size() == 0) begin
      fail($sformatf("register reply %h with no read on the line", word));
      return word;
    end
    read = reg_reads.pop_front();
    if (int'(word[39:32]) != read.addr) begin
      fail($sformatf(
           "register reply %h for address %02h, next read on the line is %02h",
           word,
           word[39:32],
           read.addr
           ));
      return word;
    end
    if (word[16]) return word;
    word[15:0] ^= 16'(upset_deviation(read.addr, read.tick));

    // Snapshot read, or no snapshot since reset
    if (read.addr == 'h0c) begin
      if (snapshot_counter < 0 || snapshot_tick < seg_origin) return word;
      value = (longint'(word[7:0]) << 16 | snapshot_low) + snapshot_adjust;
      if (verbose > 0)
        $display(
            "reply %h from the snapshot of counter %0d taken at %0d",
            word,
            snapshot_counter,
            snapshot_tick - seg_origin
        );
      word[15:0] = {8'd0, value[23:16]};
      return word;
    end
    if (read.addr != 'h0b) return word;

    counter = counter_of(read.mon_sel);
    snapshot_counter = counter;
    snapshot_tick = read.tick;
    if (counter < 0) return word;
    adjust = reported_before(counter, read.tick + DecodeDelay);
    if (verbose > 0)
      $display(
          "reply %h to MON_SEL %03h read at %0d, reported before %0d",
          word,
          read.mon_sel,
          read.tick - seg_origin,
          adjust
      );
    if (counter == TmrCounter) adjust -= upsets_before(read.tick);
    snapshot_low = longint'(word[15:0]);
    snapshot_adjust = adjust;
    word[15:0] = 16'(longint'(word[15:0]) + adjust);
    return word;
  endfunction

  // One word out of the receiver
  function automatic void receive(rx_word_t item, longint k);
    word_type_e word_type;
    int status;
    int lanes;

    word_type = word_type_e'(item.word[WORD_W-1-:4]);
    last_word_cycle = k;
    if (word_type inside {WT_HEADER, WT_RUN, WT_REG_READ}) units_received++;

    // Lane count of every event and the change in front of it
    if (item.after_change && word_type != WT_HEADER)
      fail($sformatf(
           "lane count changed to %0d ahead of word %h, not an event header", item.lanes, item.word
           ));
    if (word_type == WT_HEADER) begin
      lanes = mel_tb_epoch_lanes(int'(item.word[39:32]));
      if (lanes > 0 && lanes != item.lanes)
        fail($sformatf(
             "event header %h of an epoch with %0d lanes arrived over %0d lanes",
             item.word,
             lanes,
             item.lanes
             ));
    end

    if (verbose > 0) $display("rx %0d %h", item.strobe_tick - seg_origin, item.word);
    if (word_type == WT_RUN && item.word[38]) rejected_run(item);
    last_take = item.take_last;
    if (finished) return;
    if (word_type inside {WT_SVC_HEAD, WT_SVC_DATA}) service_word(item);
    if (word_type == WT_REG_READ) begin
      line_reply(item.word);
      if (finished) return;
      replies.push_back(item.word);
      check_replies(0);
      return;
    end
    if (finished) return;

    status = mel_check_word(longint'(item.word));
    words_checked++;
    if (status != 0) begin
      fail($sformatf("word %h: %s", item.word, mel_check_message()));
      return;
    end

    if (word_type == WT_HEADER) check_frame_not_passed(item);

    case (word_type)
      WT_HEADER: begin
        in_event = 1;
        event_hits = 0;
        event_start = -1;
        cov_kind = int'(item.word[43:42]);
        cov_lanes = item.lanes;
        cov_hit_epochs = 0;
        cov_overflow = 0;
        if (item.word[43:42] == KIND_VALIDATE) event_start = match_validate(int'(item.word[21:16]));
        slice_start = -1;
        if (item.word[43:42] == KIND_SLICE) begin
          longint placed;
          placed = mel_tb_slice_placed(int'(item.word[39:32]), int'(item.word[15:0]));
          if (placed >= 0) slice_start = placed + seg_origin;
        end
      end
      WT_PIXEL, WT_STRIP: begin
        if (word_type == WT_PIXEL) pixel_word_seen(item.word);
        event_hits++;
        cov_hit_epochs |= 1 << (word_type == WT_PIXEL ? item.word[28] : item.word[26]);
      end
      WT_LOSS: begin
        if (item.word[31:16] != 0) cov_overflow |= item.word[43:37] < 7'(NUM_DC_MAX) ? 1 : 2;
        loss_words++;
        loss_overflow += longint'(item.word[31:16]);
        loss_truncated += longint'(item.word[15:0]);
      end
      WT_TRAILER: begin
        if (in_event) event_sizes.push_back(event_hits);
        hits_matched += longint'(item.word[15:0]);
        if (event_start >= 0) latency.push_back(item.strobe_tick - event_start);
        if (slice_start >= 0) slice_latency.push_back(item.strobe_tick - slice_start);
        in_event = 0;
        event_start = -1;
        slice_start = -1;
        cov_truncated = int'(item.word[43]);
        cov_windows = mel_tb_event_windows();
        event_cov.sample();
      end
      WT_RUN: begin
        cov_run_reasons = int'({item.word[38], item.word[41:39]});
        refusal_cov.sample();
      end
      default: ;
    endcase
  endfunction

  function automatic void sample_hot(int boundary, int outcomes, int access);
    cov_hot_boundary = boundary;
    cov_hot_outcomes = outcomes;
    cov_hot_access = access;
    hot_cov.sample();
  endfunction

  function automatic void sample_fine(int point, int value);
    cov_fine_code = point == FineCode ? value : -1;
    cov_crossed = point == FineCrossed ? value : -1;
    cov_offset_refused = point == FineRefused ? value : -1;
    cov_offset_bank = point == FineBank ? value : -1;
    cov_offset_strip = point == FineStrip ? value : -1;
    cov_both_bits = point == FineBothBits ? value : -1;
    cov_fine_switch = point == FineSwitch ? value : -1;
    cov_stamp_tick = point == FineStampTick ? value : -1;
    fine_cov.sample();
  endfunction

  function automatic void pixel_accepted(int dc, col_hit_t hit);
    int key;
    int age;
    key = dc * int'(PIXELS_PER_DC) + int'(hit.addr);
    age = int'(ts_t'(time_bus[TS_W-1:0] - hit.t));
    if (age == 0) sample_fine(FineStampTick, 0);
    pixel_accepts[key].push_back('{epoch_idx: hit.epoch_idx, t: hit.t, fine: hit.fine, tot: int'(hit.tot),
                                   age: age});
    if (pixel_accepts[key].size() > AcceptedPerPixel) void'(pixel_accepts[key].pop_front());
  endfunction

  // A pixel word against the accepted hits of its pixel. The hit whose raw
  // time {T, F} lies nearest to {T_c, F_c}, within the offset range, is
  // taken as its source, and the cover notes whether the correction moved T.
  function automatic void pixel_word_seen(word_t word);
    pixel_word_t pixel;
    int key;
    int nearest;
    logic [TS_W+FINE_W-1:0] corrected;
    bit crossed;
    bit past_acceptance;
    bit nearest_past;
    pixel = pixel_word_t'(word);
    nearest_past = 0;
    sample_fine(FineCode, int'(pixel.fine));
    key = int'(pixel.src) * int'(PIXELS_PER_DC) + int'(pixel.addr);
    if (!pixel_accepts.exists(key)) return;
    corrected = {pixel.t, pixel.fine};
    nearest = MaxCorrection + 1;
    crossed = 0;
    past_acceptance = 0;
    foreach (pixel_accepts[key][i]) begin
      accepted_hit_t hit;
      int delta;
      hit = pixel_accepts[key][i];
      if (hit.epoch_idx != pixel.epoch_idx || hit.tot != int'(pixel.tot)) continue;
      delta = int'($signed(corrected - {hit.t, hit.fine}));
      past_acceptance = hit.age == 0 && delta > 0 && pixel.t != hit.t;
      if (delta < 0) delta = -delta;
      if (delta < nearest) begin
        nearest = delta;
        crossed = pixel.t != hit.t;
        nearest_past = past_acceptance;
      end
    end
    if (nearest <= MaxCorrection) sample_fine(FineCrossed, int'(crossed));
    if (nearest <= MaxCorrection && nearest_past) sample_fine(FineStampTick, 1);
  endfunction

  // An epoch toggle on time_bus. A switch decoded before it and naming its
  // tick was taken, so every offset write to a double column between the
  // two met the shadow lock.
  function automatic void epoch_toggled(ts_t at);
    longint decoded;
    toggle_cycles.push_back(cycle);
    decoded = -1;
    foreach (switch_cmds[i])
    if (switch_cmds[i].n >= seg_origin && switch_cmds[i].n < cycle && switch_cmds[i].at == at)
      decoded = switch_cmds[i].n;
    if (decoded < 0) return;
    foreach (offset_writes[i])
    if ((offset_writes[i].mask_addr & MaskAddrBits) == MaskAddrOffset &&
        (offset_writes[i].mask_addr >> 8 & 'h7f) < int'(NUM_DC) &&
        offset_writes[i].n >= decoded + LockLead && offset_writes[i].n < cycle)
      sample_fine(FineRefused, 1);
  endfunction

  function automatic void offset_write_seen(int mask_addr);
    int source;
    source = mask_addr >> 8 & 'h7f;
    if ((mask_addr & MaskAddrBits) == MaskAddrBits) sample_fine(FineBothBits, 1);
    else if (source >= int'(NUM_DC_MAX) && source < int'(NUM_DC_MAX + NUM_SG)) sample_fine(FineStrip, 1);
  endfunction

  // An offset-bank read answered. Bits 6 and 5 together address no bank,
  // and a strip group present in the build has no offsets but answers.
  function automatic void offset_reply(line_read_t read, word_t word);
    int source;
    source = read.mask_addr >> 8 & 'h7f;
    if ((read.mask_addr & MaskAddrBits) == MaskAddrBits) begin
      if (!word[16] || word[15:0] != 0)
        fail($sformatf("MASK_DATA read with MASK_ADDR %04h answered %h, not data 0 with the invalid flag set",
                       read.mask_addr, word));
      sample_fine(FineBothBits, 0);
    end else if (source >= int'(NUM_DC_MAX) && source < int'(NUM_DC_MAX + NUM_SG)) begin
      if (word[16] || word[15:0] != 0)
        fail($sformatf("offset read of strip group %0d answered %h, not data 0 with the invalid flag clear",
                       source - int'(NUM_DC_MAX), word));
      sample_fine(FineStrip, 0);
    end else if (source < int'(NUM_DC) && !word[16]) begin
      sample_fine(FineBank, read.mask_addr >> 7 & 1);
    end
  endfunction

  // The active FINE_EN read in cycle n shows the bank of cycle n + 1. Two
  // epochs next to each other with different values give a switch that
  // turned it on or off.
  function automatic void fine_en_read(longint n, logic value);
    longint epoch;
    epoch = 0;
    foreach (toggle_cycles[i]) if (toggle_cycles[i] <= n + 1) epoch++;
    fine_en_shown[epoch] = int'(value);
    if (fine_en_shown.exists(epoch - 1) && fine_en_shown[epoch-1] != int'(value))
      sample_fine(FineSwitch, int'(value));
    if (fine_en_shown.exists(epoch + 1) && fine_en_shown[epoch+1] != int'(value))
      sample_fine(FineSwitch, fine_en_shown[epoch+1]);
  endfunction

  // Interval runs of this segment. Reset restarts with both registers at 0,
  // and every HOT_LIMIT or HOT_INTERVAL write reaching the unit in cycle n
  // restarts in n + 3 with the values it leaves. HOT_INTERVAL stores the
  // whole data word clamped to 10.
  function automatic void hot_segment_start();
    int limit;
    int interval;
    longint next_reset;
    limit = 0;
    interval = 0;
    next_reset = reset_next < resets.size() ? resets[reset_next].tick : Never;
    hot_restarts.delete();
    hot_restarts.push_back('{start: seg_origin, limit: 0, period: 1 << HOT_INTERVAL_BASE});
    foreach (hot_writes[i]) begin
      if (hot_writes[i].n < seg_origin || hot_writes[i].n >= next_reset) continue;
      if (hot_writes[i].addr == RegHotLimit) limit = hot_writes[i].data & 'hf;
      else interval = hot_writes[i].data > int'(HOT_INTERVAL_MAX) ? int'(HOT_INTERVAL_MAX) : hot_writes[i].data;
      hot_restarts.push_back('{start: hot_writes[i].n + 3, limit: limit,
                             period: longint'(1) << (int'(HOT_INTERVAL_BASE) + interval)});
    end
  endfunction

  // Run in force in a cycle, or -1
  function automatic int hot_restart_at(longint c);
    int index;
    index = -1;
    foreach (hot_restarts[i]) if (hot_restarts[i].start <= c) index = i;
    return index;
  endfunction

  // An accepted pixel hit: the cover of hits next to a clear, and the
  // acceptance cycles of the pixels that the stimulus drives hot
  // A hit in the last two cycles of an interval still has its count update
  // in flight when the counts clear, which the ports cannot show, so the
  // cover takes the acceptance cycle against the clear that R1 and R2 give.
  function automatic void hot_hit(int dc, int addr, longint a);
    int r;
    longint into;
    longint next_clear;
    bit next_restart;
    foreach (hot_pixels[p])
    if (hot_pixels[p].dc == dc && hot_pixels[p].addr == addr) hot_accepts[p].push_back(a);
    r = hot_restart_at(a);
    if (r < 0 || hot_restarts[r].limit == 0) return;
    into = (a - hot_restarts[r].start) % hot_restarts[r].period;
    if (a == hot_restarts[r].start) sample_hot(3, 0, -1);
    else if (into == 0) sample_hot(1, 0, -1);
    next_clear = a - into + hot_restarts[r].period;
    next_restart = 0;
    if (r + 1 < hot_restarts.size() && hot_restarts[r+1].start <= next_clear) begin
      next_clear   = hot_restarts[r+1].start;
      next_restart = 1;
    end
    if (next_clear - a <= 2) sample_hot(next_restart ? 2 : 0, 0, -1);
  endfunction

  // A register-read reply against the read it answers, in line order
  // Hot-bank replies must match the HR records, and a strip group answers
  // a hot read with zero. Once a reply names another register than its read
  // (a read lost on a broken line), later replies are no longer matched, and
  // the test fails if it has HR or HOT records.
  function automatic void line_reply(word_t word);
    line_read_t read;
    int source;
    int data;
    if (line_reads_broken != "") return;
    while (line_read_next < line_reads.size() && line_reads[line_read_next].n < seg_origin)
      line_read_next++;
    if (line_read_next >= line_reads.size()) begin
      line_reads_broken = $sformatf("reply %h with no read left on the line", word);
      return;
    end
    read = line_reads[line_read_next++];
    if (int'(word[39:32]) != read.addr) begin
      line_reads_broken = $sformatf("reply %h for address %02h, the read at tick %0d was of %02h", word,
                                    word[39:32], read.tick, read.addr);
      return;
    end
    if (read.addr == RegFineEnActive && !word[16]) fine_en_read(read.n, word[0]);
    if (read.addr == RegMaskData && (read.mask_addr & MaskAddrOffset) != 0) offset_reply(read, word);
    if (read.addr != RegMaskData || (read.mask_addr & MaskAddrBits) != MaskAddrHot) return;
    source = read.mask_addr >> 8 & 'h7f;
    data = int'(word[15:0]);

    // Strip groups present answer zero
    if (source >= int'(NUM_DC_MAX) && source < int'(NUM_DC_MAX + NUM_SG)) begin
      if (word[16] || data != 0)
        fail($sformatf("hot-bank read of strip group %0d answered %h, not data 0 with the invalid flag clear",
                       source - int'(NUM_DC_MAX), word));
      sample_hot(-1, 0, 1);
      return;
    end
    if (source < int'(NUM_DC) && !word[16] && data != 0) sample_hot(-1, 0, 0);

    if (hot_read_bits.exists(read.tick)) begin
      hot_read_answered[read.tick] = 1;
      if (word[16] || data != hot_read_bits[read.tick])
        fail($sformatf(
             "hot-bank read of double column %0d word %0d at tick %0d answered %h, the stimulus expects %04h",
             source,
             read.mask_addr & 'hf,
             read.tick - seg_origin,
             word,
             hot_read_bits[read.tick]
             ));
    end
    foreach (hot_pixels[p])
    if (source == hot_pixels[p].dc && (read.mask_addr & 'hf) == hot_pixels[p].addr / 16) begin
      hot_shown_n.push_back(read.n);
      hot_shown_pixel.push_back(p);
      hot_shown_set.push_back(data[hot_pixels[p].addr%16]);
      if (data[hot_pixels[p].addr%16] && hot_seen[p] < 0) hot_seen[p] = read.n;
    end
  endfunction

  // Acceptance cycle of the hit that takes a pixel hot under R1 to R3, or -1
  // HOT records promise no mask, no clear and no late hit on their pixels,
  // so every accepted hit counts until the pixel is hot.
  function automatic longint hot_set_cycle(int p);
    int counts[longint];
    for (int i = 0; i < hot_accepts[p].size(); i++) begin
      longint a;
      longint key;
      int r;
      a = hot_accepts[p][i];
      r = hot_restart_at(a);
      if (r < 0 || hot_restarts[r].limit == 0) continue;
      key = longint'(r) << 32 | (a - hot_restarts[r].start) / hot_restarts[r].period;
      counts[key] = counts.exists(key) ? counts[key] + 1 : 1;
      if (counts[key] > hot_restarts[r].limit) return a;
    end
    return -1;
  endfunction

  // Interval of a cycle, counted from the start of its run
  function automatic longint hot_interval_of(longint c);
    int r;
    r = hot_restart_at(c);
    return r < 0 ? -1 : (c - hot_restarts[r].start) / hot_restarts[r].period;
  endfunction

  // Pixels driven hot and the hot-bank reads, against the stimulus and the
  // rule, and global counters 16 and 17 against the hits at the ports
  function automatic void check_hot_pixels();
    longint discards;
    if (hot_pixels.size() == 0 && hot_read_bits.size() == 0) return;
    if (line_reads_broken != "") begin
      fail($sformatf("hot-bank reads: %s", line_reads_broken));
      return;
    end
    foreach (hot_read_bits[tick])
    if (!hot_read_answered.exists(tick)) begin
      fail($sformatf("hot-bank read at tick %0d got no reply", tick - seg_origin));
      return;
    end
    if (hot_pixels.size() == 0) return;

    discards = 0;
    hot_result = "";
    foreach (hot_pixels[p]) begin
      longint set;
      int r;
      set = hot_set_cycle(p);
      if (set < 0) begin
        fail($sformatf("pixel %0d of double column %0d: its %0d accepted hits never pass the limit",
                       hot_pixels[p].addr, hot_pixels[p].dc, hot_accepts[p].size()));
        return;
      end
      r = hot_restart_at(set);
      if (hot_interval_of(set) != longint'(hot_pixels[p].interval)) begin
        fail($sformatf("pixel %0d of double column %0d passes the limit at tick %0d, in interval %0d, not %0d",
                       hot_pixels[p].addr, hot_pixels[p].dc, set - seg_origin, hot_interval_of(set),
                       hot_pixels[p].interval));
        return;
      end
      if (hot_seen[p] < 0) begin
        fail($sformatf("pixel %0d of double column %0d was never read back hot", hot_pixels[p].addr,
                       hot_pixels[p].dc));
        return;
      end
      if (hot_interval_of(hot_seen[p] - 1) != longint'(hot_pixels[p].interval) ||
          hot_restart_at(hot_seen[p] - 1) != r) begin
        fail($sformatf("pixel %0d of double column %0d was first read back hot in cycle %0d, after interval %0d",
                       hot_pixels[p].addr, hot_pixels[p].dc, hot_seen[p] - seg_origin,
                       hot_pixels[p].interval));
        return;
      end
      for (int i = 0; i < hot_accepts[p].size(); i++) if (hot_accepts[p][i] > set) discards++;

      // Double column/pixel:set@first read showing it, in cycles after the restart
      if (hot_result == "") hot_result = " hot_pixels=";
      else hot_result = {hot_result, ","};
      hot_result = {
        hot_result,
        $sformatf(
            "%0d/%0d:%0d@%0d",
            hot_pixels[p].dc,
            hot_pixels[p].addr,
            set - hot_restarts[r].start,
            hot_seen[p] - hot_restarts[r].start
        )
      };
    end

    // A read in cycle n shows the sets of hits accepted up to n - 1
    foreach (hot_shown_n[i]) begin
      int p;
      bit expected;
      p = hot_shown_pixel[i];
      expected = hot_shown_n[i] - 1 >= hot_set_cycle(p);
      if (hot_shown_set[i] != expected) begin
        fail($sformatf("hot-bank read in cycle %0d shows pixel %0d of double column %0d %s, it passes the limit at tick %0d",
                       hot_shown_n[i] - seg_origin, hot_pixels[p].addr, hot_pixels[p].dc,
                       hot_shown_set[i] ? "hot" : "not hot", hot_set_cycle(p) - seg_origin));
        return;
      end
    end

    if (svc_sum[GlobalCounterBase+16] != longint'(hot_pixels.size()))
      fail($sformatf("global counter 16 reported %0d pixels turning hot, the stimulus drives %0d",
                     svc_sum[GlobalCounterBase+16], hot_pixels.size()));
    else if (svc_sum[GlobalCounterBase+17] != discards)
      fail($sformatf("global counter 17 reported %0d hot discards, %0d hits of the hot pixels came after their sets",
                     svc_sum[GlobalCounterBase+17], discards));
    hot_result = {
      $sformatf(
          " hot_sets=%0d hot_discards=%0d hot_restart=%0d hot_interval=%0d",
          svc_sum[GlobalCounterBase+16],
          discards,
          hot_restarts[hot_restarts.size()-1].start - seg_origin,
          hot_restarts[hot_restarts.size()-1].period
      ),
      hot_result
    };
  endfunction

  function automatic void sample_reject(int outcome, int when, int runs, int two_slots);
    cov_reject_outcome = outcome;
    cov_reject_when = when;
    cov_rejected_runs = runs;
    cov_two_slots = two_slots;
    reject_cov.sample();
  endfunction

  // Cases as the checker resolved them, bits as in mel_tb_dpi.c
  function automatic void sample_reject_outcomes();
    int cases;
    cases = mel_tb_reject_cases();
    for (int outcome = 0; outcome < 3; outcome++)
    if (cases[outcome]) sample_reject(outcome, -1, 0, 0);
    for (int when = 0; when < 3; when++) if (cases[3+when]) sample_reject(-1, when, 0, 0);
    if (cases[6]) sample_reject(-1, -1, 1, 0);
    if (cases[7]) sample_reject(-1, -1, 0, 1);
  endfunction

  // A rejected Run word stands for one VALIDATE, and it opens its slot
  // A service frame that the framer could take before the slot waited must
  // have gone first. The frame was offered by one cycle after its latest
  // build cycle, and the framer was at a boundary from the cycle after it
  // took the word before.
  function automatic void rejected_run(rx_word_t item);
    longint offered;
    longint boundary;
    longint waits;
    if (item.word[43:42] != KIND_VALIDATE || item.word[41:39] != '0 || item.word[15:0] != 16'd1 ||
        item.word[31:16+TAG_W] != '0)
      fail($sformatf("rejected Run word %h is not kind VALIDATE, no reason, one tag", item.word));
    rejected_runs++;
    if (!frame_first || !reg_track || exact == 0 || lanes_stall > 0 || svc_build_limit < 0 ||
        svc_limit_frame != svc_received.size())
      return;
    waits = mel_check_next_wait();
    if (waits < 0) return;
    waits += seg_origin;
    offered = svc_build_limit + 1;
    boundary = last_take < 0 ? offered : last_take + 1;
    if (boundary < offered) boundary = offered;
    if (boundary < waits)
      fail($sformatf(
           "rejected Run word %h went ahead of service frame %0d, which was offered and at a boundary by cycle %0d, before the slot waited from cycle %0d",
           item.word,
           svc_limit_frame,
           boundary - seg_origin,
           waits - seg_origin
           ));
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

  // A line with nothing scheduled carries IDLE frames on the grid of the
  // last frame, and zero before the first one.
  localparam logic [FRAME_W-CRC_W-1:0] IdleHead = {1'b0, OP_IDLE, IDLE_PAYLOAD};
  localparam logic [FRAME_W-1:0] IdleFrame = {IdleHead, crc4(IdleHead)};
  longint idle_grid = -1;

  function automatic logic line_bit(longint n);
    if (frames.exists(n)) idle_grid = n;
    if (line_bits.exists(n)) return line_bits[n];
    if (idle_grid < 0) return 1'b0;
    return IdleFrame[FRAME_W-1-int'((n-idle_grid)%longint'(FRAME_W))];
  endfunction

  // The oldest waiting hit that is due by cycle n, once the bus is free or
  // its hit is being taken
  function automatic bit next_offer(int bus, logic valid, logic ready, longint n,
                                    output fe_hit_t entry);
    if ((valid && !ready) || fe_pending[bus].size() == 0 || fe_pending[bus][0].offer > n) return 0;
    entry = fe_pending[bus].pop_front();
    return 1;
  endfunction

  // Strobes held by strobe_stop and strobe_resume, or by the first spell left
  function automatic bit strobes_stopped(longint n);
    if (strobe_stop >= 0 && n >= strobe_stop && (strobe_resume < 0 || n < strobe_resume)) return 1;
    return spell_from.size() > 0 && n >= spell_from[0];
  endfunction

  function automatic void drive_next();
    longint n;
    n = cycle + 1;

    cmd_serial   <= line_bit(n);
    strip_prompt <= prompt_next;

    for (int dc = 0; dc < NUM_DC; dc++) begin
      fe_hit_t entry;
      if (col_valid[dc] && col_ready[dc]) begin
        col_valid[dc] <= 1'b0;
        col_live[dc]  <= 1'b0;
      end

      // A live hit not taken in its stamp cycle holds the time it showed
      if (col_valid[dc] && !col_ready[dc] && col_live[dc]) begin
        col_hit_held[dc].epoch_idx <= time_bus[TS_W];
        col_hit_held[dc].t <= time_bus[TS_W-1:0];
        col_live[dc] <= 1'b0;
      end
      if (next_offer(dc, col_valid[dc], col_ready[dc], n, entry)) begin
        col_valid[dc] <= 1'b1;
        col_live[dc] <= entry.live;
        if (entry.live) live_waiting--;
        col_hit_held[dc] <= '{
            addr: PIX_ADDR_W'(entry.index),
            epoch_idx: entry.epoch_idx,
            t: entry.t,
            fine: entry.fine,
            tot: TOT_W'(entry.tot)
        };
      end
    end

    for (int g = 0; g < NUM_SG; g++) begin
      fe_hit_t entry;
      if (strip_valid[g] && strip_ready[g]) strip_valid[g] <= 1'b0;
      if (next_offer(int'(NUM_DC) + g, strip_valid[g], strip_ready[g], n, entry)) begin
        strip_valid[g] <= 1'b1;
        strip_hit[g] <= '{
            strip: STRIP_IDX_W'(entry.index),
            epoch_idx: entry.epoch_idx,
            t: entry.t,
            tot: TOT_W'(entry.tot)
        };
      end
    end

    while (spell_until.size() > 0 && n >= spell_until[0]) begin
      void'(spell_from.pop_front());
      void'(spell_until.pop_front());
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_strobe[l] <= n == next_strobe[l] && !strobes_stopped(n);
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

  // Percentiles and maximum of a sorted queue for the result line. The event
  // sizes name only their first field, so the first prefix can differ.
  function automatic string percentile_fields(longint sorted[$], int percents[$],
                                              string first_prefix, string prefix);
    string text;
    text = "";
    foreach (percents[i])
    text = {
      text,
      $sformatf(
          " %sp%0d=%0d", i == 0 ? first_prefix : prefix, percents[i], percentile(sorted, percents[i])
      )
    };
    return {text, $sformatf(" %smax=%0d", prefix, sorted[sorted.size()-1])};
  endfunction

  // Event sizes in bins of 16 hits, up to the cap
  function automatic string size_histogram(longint sorted_sizes[$]);
    int counts[17];
    string text;
    foreach (counts[i]) counts[i] = 0;
    foreach (sorted_sizes[i]) counts[sorted_sizes[i] >= 256 ? 16 : int'(sorted_sizes[i] / 16)]++;
    text = "";
    foreach (counts[i])
    if (counts[i] > 0)
      text = {text, text == "" ? "" : ",", $sformatf("%0d-%0d:%0d", i * 16, i * 16 + 15, counts[i])};
    return text;
  endfunction

  // Latency dump for load runs pooled over several seeds
  // (+latency_file=<path>)
  function automatic void dump_latencies(longint expected, longint missing);
    string path;
    int fd;
    if (!$value$plusargs("latency_file=%s", path)) return;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "loss_limit_ppm %0d", loss_limit_ppm);
    $fdisplay(fd, "latency_limit %0d", latency_limit);
    $fdisplay(fd, "expected_hits %0d", expected);
    $fdisplay(fd, "missing_hits %0d", missing);
    $fdisplay(fd, "latencies %0d", latency.size());
    foreach (latency[i]) $fdisplay(fd, "%0d", latency[i]);
    $fclose(fd);
  endfunction

  function automatic void finish_run();
    int errors;
    longint sizes[$];
    longint expected;
    longint missing;
    string stats;

    if (expect_hang) begin
      fail("the hang watchdog did not fire");
      return;
    end
    check_replies(1);
    if (finished) return;
    if (hits_accepted != hits_captured) begin
      fail($sformatf("%0d of the %0d hits of the stimulus were accepted at the ports", hits_accepted,
                     hits_captured));
      return;
    end
    mel_model_finish();
    errors = mel_check_end();
    if (errors != 0) begin
      fail($sformatf("%0d errors at end, last: %s", errors, mel_check_message()));
      return;
    end

    latency.sort();
    slice_latency.sort();
    foreach (event_sizes[i]) sizes.push_back(longint'(event_sizes[i]));
    sizes.sort();
    expected = longint'(mel_check_stat(STAT_EXPECTED_HITS));
    missing = longint'(mel_check_stat(STAT_MISSING_HITS));
    stats = $sformatf("words=%0d events=%0d align_rounds=%0d", words_checked, event_sizes.size(),
                      rx.align_rounds);
    if (rx.lane_changes > 0) stats = {stats, $sformatf(" lane_changes=%0d", rx.lane_changes)};
    if (svc_frames > 0) stats = {stats, $sformatf(" service_frames=%0d", svc_frames)};
    if (upsets.size() > 0) stats = {stats, $sformatf(" tmr_corrections=%0d", tmr_expected)};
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
        percentile_fields(latency, '{50, 99}, "latency_", "latency_"),
        $sformatf(" samples=%0d", latency.size())
      };
    // Slices count from the tick the table placed them
    if (slice_latency.size() > 0)
      stats = {
        stats,
        percentile_fields(slice_latency, '{50, 99}, "slice_latency_", "slice_latency_"),
        $sformatf(" slices=%0d", slice_latency.size())
      };
    if (sizes.size() > 0)
      stats = {stats, percentile_fields(sizes, '{50, 90, 99}, "event_hits_", "")};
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
    if (sizes.size() > 0) stats = {stats, " event_hits_histogram=", size_histogram(sizes)};
    stats = {stats, hot_result, counter_result};
    dump_latencies(expected, missing);
    if (finished) return;

    // Measurement limits
    if (latency.size() < min_validations) begin
      fail($sformatf("%0d validations measured, at least %0d needed: %s", latency.size(),
                     min_validations, stats));
      return;
    end
    if (loss_limit_ppm >= 0 && (expected == 0 || missing * 1000000 >= expected * longint'(loss_limit_ppm)))
    begin
      fail($sformatf("loss not below %0d ppm: %s", loss_limit_ppm, stats));
      return;
    end
    if (latency_limit >= 0 && (latency.size() == 0 || percentile(latency, 99) >= longint'(latency_limit)))
    begin
      fail($sformatf("99th-percentile latency not below %0d cycles: %s", latency_limit, stats));
      return;
    end
    finish_test(1, stats);
  endfunction

endmodule
