// Unit testbench classes of the match core: stimulus, reference model and checker
package mel_match_buffer_tb_pkg;
  import mel_pkg::*;

  localparam int unsigned PAYLOAD_MAX_W = 20;
  typedef logic [PAYLOAD_MAX_W-1:0] payload_bits_t;

  typedef struct packed {
    logic [PIX_ADDR_W-1:0] addr;
    logic [TOT_W-1:0]      tot;
    fine_t                 fine;
  } dc_payload_t;

  typedef struct packed {
    logic [STRIP_IDX_W-1:0] first;
    logic [STRIP_IDX_W-1:0] last;
    logic [TOT_W-1:0]       tot;
  } strip_payload_t;

  // Latency bounds that the match-core contract leaves open. The checker
  // accepts any core that stays inside them, and the scan bound adds DEPTH.
  localparam int OverflowLatencyMax = 3;
  localparam int Lookahead = 8;
  localparam int FreeSlack = 0;
  localparam int ScanSlack = 1;
  localparam int RecordSlack = 4;
  localparam int ReleaseGap = 16;
  localparam int MaxCandidates = 1024;
  localparam int BcastSpacing = 4;
  localparam int HorizonHold = NE_LATENCY + 1;
  localparam int Never = 32'h3fff_ffff;
  localparam int LossMax = (1 << LOSS_CNT_W) - 1;

  // What a far mark found in an entry's place. The core sets an entry's far
  // bit up to one scan round after ENTRY_FAR_AGE, so an entry that is that
  // old at the mark may be taken either way.
  typedef enum byte {
    MarkNone,
    MarkCandidate,
    MarkFar,
    MarkOpen
  } mark_state_e;

  // ---------------------------------------------------------------------
  // Port values of one cycle
  // ---------------------------------------------------------------------

  typedef struct {
    tsx_t          now;
    logic          wr_valid;
    logic          wr_drop;
    payload_bits_t wr_payload;
    tsx_t          wr_t;
    logic          wr_epoch;
    bcast_t        bcast;
    horizon_t      horizon;
    release_t      rel;
    logic          cp_ready;
  } drive_t;

  typedef struct {
    int                    cycle;
    logic                  rst_n;
    drive_t                in;
    logic                  ne;
    logic                  credit;
    logic                  cp_valid;
    logic                  cp_marker;
    logic [SLOT_W-1:0]     cp_slot;
    payload_bits_t         cp_payload;
    ts_t                   cp_t;
    logic                  cp_epoch;
    logic [LOSS_CNT_W-1:0] cp_loss;
    logic                  overflow;
    logic                  expired;
    int                    used;
  } sample_t;

  // ---------------------------------------------------------------------
  // Time helpers
  // ---------------------------------------------------------------------

  // Signed distance from t to now on the 18-bit timeline
  function automatic int age_of(tsx_t now, tsx_t t);
    tsx_t d;
    d = tsx_t'(now - t);
    return d[TSX_W-1] ? int'(d) - (1 << TSX_W) : int'(d);
  endfunction

  function automatic tsx_t tsx_add(tsx_t t, int delta);
    return tsx_t'(int'(t) + delta);
  endfunction

  function automatic tsx_t tsx_min(tsx_t a, tsx_t b);
    return tsx_before(b, a) ? b : a;
  endfunction

  function automatic tsx_t tsx_max(tsx_t a, tsx_t b);
    return tsx_before(a, b) ? b : a;
  endfunction

  // A drop record [low, high] and a window [start, start + width] share a tick
  function automatic logic range_overlaps(tsx_t low, tsx_t high, tsx_t start,
                                          logic [WIN_W-1:0] width);
    tsx_t span;
    tsx_t offset;
    span   = tsx_t'(high - low);
    offset = tsx_t'(start - low);
    return tsx_in_window(
        low, start, width
    ) || tsx_in_window(
        high, start, width
    ) || (offset <= span);
  endfunction

  function automatic ts_t out_time(tsx_t t, ts_t base);
    tsx_t d;
    d = tsx_t'(t - tsx_t'(base));
    return d[TS_W-1:0];
  endfunction

  // ---------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------

  // Own xorshift generator, so a seed gives the same run on every simulator
  class mb_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int below(int n);
      if (n <= 0) return 0;
      return int'(next() % 64'(n));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int permille);
      return below(1000) < permille;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Reference model records
  // ---------------------------------------------------------------------

  class mb_entry;
    int            id;
    tsx_t          t;
    longint        tick;
    logic          epoch;
    payload_bits_t payload;
    int            wr_cycle;
    bit            claimed;
    bit            released;
    int            dead_from     = Never;
    int            open_holders;
    int            last_done     = -1;
    mark_state_e   mark_state    [NUM_SLOTS];
  endclass

  class mb_vector;
    int      id;
    int      bcast_cycle;
    bcast_t  bc;
    mb_entry hits        [$];
    int      next_hit;
    bit      ne_checked;
  endclass

  typedef struct {
    bit   used;
    tsx_t low;
    tsx_t high;
    int   count;
    int   seq;
    int   dead_from;
  } drop_rec_t;

  // One legal state of the drop records, with the loss it predicts for every
  // match vector still queued. Record freeing time is open in the contract,
  // so the model carries every state that a legal core can be in.
  class mb_cand;
    drop_rec_t rec      [2] [DROP_RECS_PER_EPOCH];
    int        next_seq;
    int        loss     [$];

    function mb_cand copy();
      mb_cand c;
      c = new();
      c.rec = rec;
      c.next_seq = next_seq;
      c.loss = loss;
      return c;
    endfunction

    function string key();
      string s;
      s = "";
      for (int e = 0; e < 2; e++) begin
        int order[$];
        for (int r = 0; r < DROP_RECS_PER_EPOCH; r++) if (rec[e][r].used) order.push_back(r);
        order.sort() with (rec[e][item].seq);
        foreach (order[i]) begin
          drop_rec_t d;
          d = rec[e][order[i]];
          s = {s, $sformatf("%0d:%0d-%0d*%0d@%0d;", e, d.low, d.high, d.count, d.dead_from)};
        end
      end
      foreach (loss[i]) s = {s, $sformatf("L%0d", loss[i])};
      return s;
    endfunction

    function int loss_for(bcast_t bc);
      int sum;
      sum = 0;
      for (int e = 0; e < 2; e++) begin
        if (!bc.win[e].claim) continue;
        for (int r = 0; r < DROP_RECS_PER_EPOCH; r++) begin
          if (rec[e][r].used && range_overlaps(
                  rec[e][r].low, rec[e][r].high, bc.win[e].start, bc.win[e].width
              ))
            sum += rec[e][r].count;
        end
      end
      return sum > LossMax ? LossMax : sum;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Reference model and checker
  // ---------------------------------------------------------------------

  // The model runs Lookahead cycles behind the ports. It needs the later
  // cycles for ne and for overflow_o, whose latency the contract leaves
  // open and which we learn from the first certain drop.
  class mb_model;
    int       depth;
    int       payload_w;
    sample_t  trace            [$];
    int       overflow_latency      = -1;
    bit       in_reset              = 1;
    int       first_cycle           = -1;
    int       errors;
    int       max_errors            = 10;
    int       next_entry_id;
    int       next_vector_id;
    mb_entry  entries          [$];
    mb_vector vectors          [$];
    mb_cand   cands            [$];
    int       bcasts;
    int       credits;
    int       expected_expired;
    int       seen_expired;
    int       last_bcast_cycle      = -100;
    bit       have_last_drop   [2];
    tsx_t     last_drop_t      [2];
    tsx_t     released_low     [2];
    tsx_t     released_high    [2];
    bit       released_range   [2];
    sample_t  prev;
    bit       have_prev;
    int       coverage[string];
    bit       verbose;
    int       peak_candidates;
    longint   elapsed;
    tsx_t     last_now;
    bit       have_now;
    bit       mark_seen        [NUM_SLOTS] [2];

    function new(int depth_value, int payload_width);
      mb_cand c;
      depth = depth_value;
      payload_w = payload_width;
      c = new();
      cands.push_back(c);
    endfunction

    function void fail(int cycle, string msg);
      errors++;
      if (errors <= max_errors) $display("ERROR cycle %0d: %s", cycle, msg);
    endfunction

    function void hit_cover(string name);
      if (coverage.exists(name)) coverage[name]++;
      else coverage[name] = 1;
    endfunction

    function payload_bits_t payload_mask(payload_bits_t p);
      return p & payload_bits_t'((1 << payload_w) - 1);
    endfunction

    // Far by its unwrapped age. The core marks an entry up to one scan round
    // later, and no port shows the difference, because a near window never
    // holds an entry that old and a near horizon kills it by its time anyway.
    function bit entry_far(mb_entry e);
      return elapsed - e.tick >= longint'(ENTRY_FAR_AGE);
    endfunction

    function bit past_half_range(mb_entry e);
      return elapsed - e.tick >= longint'(1 << (TSX_W - 1));
    endfunction

    // Lookahead into the trace, or null when the cycle is not there
    function bit peek(int cycle, output sample_t s);
      int idx;
      if (trace.size() == 0) return 0;
      idx = cycle - trace[0].cycle;
      if (idx < 0 || idx >= trace.size()) return 0;
      s = trace[idx];
      return 1;
    endfunction

    function void push(sample_t s);
      trace.push_back(s);
      while (trace.size() > Lookahead) begin
        step(trace[0]);
        void'(trace.pop_front());
      end
    endfunction

    // Occupancy bounds
    function int scan_limit();
      return depth + ScanSlack;
    endfunction

    function int ready_cycle(mb_entry e);
      int r;
      if (e.dead_from == Never || e.open_holders != 0) return Never;
      r = e.dead_from + scan_limit();
      if (e.last_done > r) r = e.last_done;
      return r;
    endfunction

    // Every entry leaves on its own deadline, wherever it sits
    function void retire_entries(int cycle);
      mb_entry kept[$];
      foreach (entries[i]) begin
        int ready;
        ready = ready_cycle(entries[i]);
        if (ready != Never && ready + FreeSlack <= cycle) begin
          if (i != 0) hit_cover("freed_behind_older");
          continue;
        end
        kept.push_back(entries[i]);
      end
      entries = kept;
    endfunction

    // A copier may capture an entry well before its handshake, so a dead
    // entry counts as possibly free even while a vector still has to send it.
    // Data checks on the copies catch an entry freed and overwritten too early.
    function bit may_be_free(mb_entry e, int cycle);
      return e.dead_from <= cycle - 1;
    endfunction

    function int occupancy_low(int cycle);
      int n;
      n = 0;
      foreach (entries[i]) if (!may_be_free(entries[i], cycle)) n++;
      return n;
    endfunction

    function bit vector_pending_with_hits();
      foreach (vectors[i]) if (vectors[i].hits.size() != 0) return 1;
      return 0;
    endfunction

    // Candidate bookkeeping
    function void dedupe(int cycle);
      mb_cand kept[$];
      bit seen[string];
      foreach (cands[i]) begin
        string k;
        k = cands[i].key();
        if (seen.exists(k)) continue;
        seen[k] = 1;
        kept.push_back(cands[i]);
      end
      cands = kept;
      if (cands.size() > peak_candidates) peak_candidates = cands.size();
      if (cands.size() > MaxCandidates) begin
        fail(cycle, $sformatf("testbench limit: %0d drop-record states", cands.size()));
        cands = cands[0:MaxCandidates-1];
      end
    endfunction

    function string loss_choices(int index);
      string s;
      s = "";
      foreach (cands[i]) s = {s, $sformatf(" %0d", cands[i].loss[index])};
      return s;
    endfunction

    // Keeps the states whose loss for vector index passes the test
    function bit prune_loss(int index, int value, bit nonzero_only, bit nonzero);
      mb_cand kept[$];
      foreach (cands[i]) begin
        int l;
        l = cands[i].loss[index];
        if (nonzero_only ? ((l != 0) == nonzero) : (l == value)) kept.push_back(cands[i]);
      end
      if (kept.size() == 0) return 0;
      cands = kept;
      return 1;
    endfunction

    function void reset_state(int cycle);
      mb_cand c;
      if (entries.size() != 0 || vectors.size() != 0) hit_cover("reset_mid_traffic");
      if (seen_expired > expected_expired)
        fail(cycle, $sformatf(
             "expired_o pulsed %0d times for %0d dead unclaimed entries",
             seen_expired,
             expected_expired
             ));
      entries.delete();
      vectors.delete();
      cands.delete();
      c = new();
      cands.push_back(c);
      bcasts = 0;
      credits = 0;
      expected_expired = 0;
      seen_expired = 0;
      have_last_drop = '{0, 0};
      released_range = '{0, 0};
      last_bcast_cycle = -100;
      mark_seen = '{default: 0};
    endfunction

    // Horizon and release
    function void count_expiry(mb_entry e, int cycle, string cause);
      expected_expired++;
      if (verbose) $display("EXPIRY entry %0d T_x %0d by %s at %0d", e.id, e.t, cause, cycle);
    endfunction

    // A near horizon of index e lies after t. A far one kills nothing by time.
    function bit horizon_after(sample_t s, logic e, tsx_t t);
      return s.in.horizon.valid[e] && !s.in.horizon.far_past[e] &&
          tsx_before(t, s.in.horizon.time_x[e]);
    endfunction

    function void update_dead(sample_t s);
      int c;
      bit near_horizon;
      c = s.cycle;
      foreach (entries[i]) begin
        mb_entry e;
        e = entries[i];
        if (e.dead_from != Never) continue;
        near_horizon = s.in.horizon.valid[e.epoch] && !s.in.horizon.far_past[e.epoch];
        if ((near_horizon && entry_far(e)) || horizon_after(s, e.epoch, e.t)) begin
          e.dead_from = c;
          if (!e.claimed) count_expiry(e, c, "horizon");
          if (past_half_range(e)) hit_cover("far_kill_past_half_range");
        end
      end
      foreach (cands[k]) begin
        for (int e = 0; e < 2; e++) begin
          for (int r = 0; r < DROP_RECS_PER_EPOCH; r++) begin
            if (!cands[k].rec[e][r].used) continue;
            if (cands[k].rec[e][r].dead_from == Never && s.in.horizon.valid[e] &&
                !s.in.horizon.far_past[e] && tsx_before(
                    cands[k].rec[e][r].high, s.in.horizon.time_x[e]
                ))
              cands[k].rec[e][r].dead_from = c;
            if (cands[k].rec[e][r].dead_from + RecordSlack <= c) cands[k].rec[e][r].used = 0;
          end
        end
      end
    endfunction

    function void apply_release(sample_t s);
      int idx;
      bit any_entry;
      bit any_record;
      if (!s.in.rel.valid) return;
      idx = int'(s.in.rel.idx);
      any_entry = 0;
      any_record = 0;
      foreach (entries[i]) begin
        mb_entry e;
        e = entries[i];
        if (e.epoch != idx[0]) continue;
        if (e.dead_from == Never) begin
          any_entry   = 1;
          e.dead_from = s.cycle;
          if (!e.claimed) count_expiry(e, s.cycle, "release");
        end
        e.released = 1;
      end
      foreach (cands[k]) begin
        for (int r = 0; r < DROP_RECS_PER_EPOCH; r++) begin
          if (!cands[k].rec[idx][r].used) continue;
          any_record = 1;
          if (!released_range[idx]) begin
            released_low[idx]   = cands[k].rec[idx][r].low;
            released_high[idx]  = cands[k].rec[idx][r].high;
            released_range[idx] = 1;
          end else begin
            released_low[idx]  = tsx_min(released_low[idx], cands[k].rec[idx][r].low);
            released_high[idx] = tsx_max(released_high[idx], cands[k].rec[idx][r].high);
          end
          cands[k].rec[idx][r].used = 0;
        end
      end
      if (any_entry) hit_cover("release_with_entries");
      if (any_record) hit_cover("release_with_records");
      dedupe(s.cycle);
    endfunction

    // Broadcast: parallel match and loss of every candidate state
    function void apply_bcast(sample_t s);
      mb_vector v;
      int c;
      if (!s.in.bcast.valid) return;
      c = s.cycle;
      v = new();
      v.id = next_vector_id++;
      v.bcast_cycle = c;
      v.bc = s.in.bcast;
      if (c - last_bcast_cycle == BcastSpacing) hit_cover("bcast_four_apart");
      last_bcast_cycle = c;
      if (occupancy_low(c) >= depth) hit_cover("bcast_while_full");
      for (int e = 0; e < 2; e++) begin
        if (v.bc.win[e].claim && v.bc.win[e].far_past && !mark_seen[v.bc.slot][e])
          fail(c, $sformatf("testbench: far window of slot %0d index %0d before any far mark",
                            v.bc.slot, e));
      end
      foreach (entries[i]) begin
        mb_entry e;
        epoch_win_t w;
        tsx_t finish;
        e = entries[i];
        w = v.bc.win[e.epoch];
        if (!w.claim) continue;
        finish = tsx_add(w.start, int'(w.width));
        if (e.t == tsx_add(w.start, -1) || e.t == tsx_add(finish, 1)) hit_cover("edge_outside");
        if (!tsx_in_window(e.t, w.start, w.width)) continue;
        if (entry_far(e) && !w.far_past) begin
          hit_cover("far_entry_in_near_window");
          continue;
        end

        // A far window claims only what its mark found held and near
        if (w.far_past && e.dead_from == Never) begin
          case (e.mark_state[v.bc.slot])
            MarkCandidate: ;
            MarkOpen: begin
              fail(c, $sformatf(
                   "testbench: entry %0d turned far at the mark of slot %0d", e.id, v.bc.slot));
              continue;
            end
            MarkFar: begin
              hit_cover("far_skip_far_at_mark");
              continue;
            end
            default: begin
              hit_cover("far_skip_written_after_mark");
              continue;
            end
          endcase
        end
        if (entry_far(e)) hit_cover("far_entry_matched");
        else if (w.far_past) hit_cover("near_entry_in_far_window");
        if (past_half_range(e)) hit_cover("far_match_past_half_range");
        if (e.released) begin
          hit_cover("released_entry_in_window");
          continue;
        end
        if (e.dead_from != Never) begin
          fail(c, $sformatf(
               "testbench: horizon passed entry %0d inside window of slot %0d", e.id, v.bc.slot));
          continue;
        end
        v.hits.push_back(e);
        e.claimed = 1;
        e.open_holders++;
        if (e.t == w.start) hit_cover("edge_start");
        if (e.t == finish) hit_cover("edge_end");
        if (e.t == finish && e.wr_cycle == c - 1) hit_cover("edge_write_last_tick");
        if (finish < w.start) hit_cover("window_wraps_2e18");
        if (out_time(w.start, w.base) > out_time(finish, w.base)) hit_cover("window_wraps_2e16");
        if (e.wr_cycle == first_cycle) hit_cover("write_after_reset_matched");
      end
      for (int e = 0; e < 2; e++) begin
        if (v.bc.win[e].claim && released_range[e] && range_overlaps(
                released_low[e], released_high[e], v.bc.win[e].start, v.bc.win[e].width
            ))
          hit_cover("released_record_in_window");
      end
      if (v.hits.size() != 0) hit_cover("vector_with_hits");
      foreach (cands[k]) cands[k].loss.push_back(cands[k].loss_for(v.bc));
      vectors.push_back(v);
      bcasts++;
    endfunction

    // Far marks of this cycle. The core takes them one cycle later, from
    // the places written up to this cycle, so a broadcast of the same cycle
    // still sees the earlier marks.
    function void apply_marks(sample_t s);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int e = 0; e < 2; e++) begin
          if (!s.in.bcast.far_mark[slot][e]) continue;
          if (mark_seen[slot][e]) hit_cover("far_mark_again");
          mark_seen[slot][e] = 1;
          hit_cover("far_mark");
          foreach (entries[i]) begin
            longint age;
            if (entries[i].epoch != 1'(e)) continue;
            age = elapsed - entries[i].tick;
            if (age < longint'(ENTRY_FAR_AGE)) entries[i].mark_state[slot] = MarkCandidate;
            else if (age > longint'(ENTRY_FAR_AGE) + longint'(scan_limit()) + 2)
              entries[i].mark_state[slot] = MarkFar;
            else entries[i].mark_state[slot] = MarkOpen;
          end
        end
      end
    endfunction

    // Drop into the records of every candidate state
    function void apply_drop(sample_t s, int cycle);
      mb_cand next_cands[$];
      logic   e;
      tsx_t   t;
      e = s.in.wr_epoch;
      t = s.in.wr_t;
      if (have_last_drop[e] && tsx_before(t, last_drop_t[e])) hit_cover("drop_out_of_order");
      have_last_drop[e] = 1;
      last_drop_t[e] = t;
      if (vector_pending_with_hits()) hit_cover("drop_during_match");
      foreach (cands[k]) begin
        int optional[$];
        for (int r = 0; r < DROP_RECS_PER_EPOCH; r++)
        if (cands[k].rec[e][r].used && cands[k].rec[e][r].dead_from <= cycle - 1)
          optional.push_back(r);
        for (int mask = 0; mask < (1 << optional.size()); mask++) begin
          mb_cand c;
          int free_slot;
          int newest;
          c = cands[k].copy();
          foreach (optional[i]) if (mask[i]) c.rec[e][optional[i]].used = 0;
          free_slot = -1;
          newest = -1;
          for (int r = 0; r < DROP_RECS_PER_EPOCH; r++) begin
            if (!c.rec[e][r].used) begin
              if (free_slot < 0) free_slot = r;
            end else if (newest < 0 || c.rec[e][r].seq > c.rec[e][newest].seq) begin
              newest = r;
            end
          end
          if (free_slot >= 0) begin
            c.rec[e][free_slot].used = 1;
            c.rec[e][free_slot].low = t;
            c.rec[e][free_slot].high = t;
            c.rec[e][free_slot].count = 1;
            c.rec[e][free_slot].seq = c.next_seq++;
            c.rec[e][free_slot].dead_from = Never;
            if (horizon_after(s, e, t)) c.rec[e][free_slot].dead_from = cycle;
          end else begin
            c.rec[e][newest].low  = tsx_min(c.rec[e][newest].low, t);
            c.rec[e][newest].high = tsx_max(c.rec[e][newest].high, t);
            if (c.rec[e][newest].count < LossMax) c.rec[e][newest].count++;
            if (!horizon_after(s, e, c.rec[e][newest].high)) c.rec[e][newest].dead_from = Never;
            hit_cover("drop_merge");
          end
          next_cands.push_back(c);
        end
      end
      cands = next_cands;
      dedupe(cycle);
    endfunction

    // A write: stored, dropped, or resolved through overflow_o
    function void apply_write(sample_t s);
      int c;
      int occupancy_high;
      int occupancy_min;
      bit sure;
      bit dropped;
      sample_t later;
      bit seen_pulse;
      bit have_pulse;
      bit reset_follows;
      c = s.cycle;
      have_pulse = 0;
      seen_pulse = 0;
      reset_follows = 0;
      if (overflow_latency >= 0 && peek(c + overflow_latency, later)) begin
        have_pulse = later.rst_n;
        seen_pulse = later.overflow;
        reset_follows = !later.rst_n;
      end
      if (!s.in.wr_valid) begin
        if (have_pulse && seen_pulse) fail(c + overflow_latency, "overflow_o without a drop");
        return;
      end

      // Certain and open outcomes
      occupancy_high = entries.size();
      occupancy_min  = occupancy_low(c);
      if (s.in.wr_drop) begin
        sure = 1;
        dropped = 1;
        hit_cover("wr_drop");
      end else if (occupancy_min >= depth) begin
        sure = 1;
        dropped = 1;
        hit_cover("drop_full");
      end else if (occupancy_high < depth) begin
        sure = 1;
        dropped = 0;
      end else begin
        sure = 0;
        dropped = 0;
      end

      // Learn the overflow latency from the first certain drop
      if (overflow_latency < 0 && sure && dropped) begin
        for (int k = 0; k <= OverflowLatencyMax; k++) begin
          if (peek(c + k, later) && later.overflow) begin
            overflow_latency = k;
            break;
          end
        end
        if (overflow_latency < 0) fail(c, "no overflow_o pulse after a drop");
        else if (peek(c + overflow_latency, later)) begin
          have_pulse = 1;
          seen_pulse = 1;
        end
      end

      // Compare with the core
      if (!sure) begin
        hit_cover("write_open_outcome");
        if (reset_follows) dropped = 0;
        else if (!have_pulse)
          fail(c, "testbench: write outcome open before overflow_o latency is known");
        else dropped = seen_pulse;
      end else if (have_pulse && seen_pulse != dropped) begin
        if (dropped)
          fail(c, $sformatf("write T_x %0d dropped but overflow_o stayed low", s.in.wr_t));
        else
          fail(c, $sformatf(
               "write T_x %0d dropped with %0d entries held at most (must have been stored)",
               s.in.wr_t,
               occupancy_high
               ));
      end
      if (!sure && !dropped && occupancy_min >= depth)
        fail(c, "write stored while every entry was held");

      if (dropped) begin
        apply_drop(s, c);
      end else begin
        mb_entry e;
        e = new();
        e.id = next_entry_id++;
        e.t = s.in.wr_t;
        e.epoch = s.in.wr_epoch;
        e.payload = payload_mask(s.in.wr_payload);
        e.wr_cycle = c;
        e.tick = elapsed - longint'(age_of(s.in.now, e.t));
        if (horizon_after(s, e.epoch, e.t)) begin
          e.dead_from = c;
          count_expiry(e, c, "arrival");
        end
        if (s.in.bcast.valid && s.in.bcast.win[e.epoch].claim && tsx_in_window(
                e.t, s.in.bcast.win[e.epoch].start, s.in.bcast.win[e.epoch].width
            ))
          fail(c, "testbench: hit written in the broadcast cycle of its own window");
        if (s.in.bcast.valid) hit_cover("write_with_bcast");
        entries.push_back(e);
        if (c == first_cycle) hit_cover("write_first_cycle_after_reset");
      end
    endfunction

    // A drop in the broadcast cycle may or may not be in that vector's loss
    function void same_cycle_loss(sample_t s);
      mb_cand extra[$];
      int last;
      if (!(s.in.bcast.valid && s.in.wr_valid)) return;
      foreach (cands[k]) begin
        int after;
        last  = cands[k].loss.size() - 1;
        after = cands[k].loss_for(s.in.bcast);
        if (after != cands[k].loss[last]) begin
          mb_cand c;
          c = cands[k].copy();
          c.loss[last] = after;
          extra.push_back(c);
        end
      end
      foreach (extra[i]) cands.push_back(extra[i]);
      dedupe(s.cycle);
    endfunction

    function void check_ne(sample_t s);
      sample_t later;
      mb_vector v;
      int index;
      if (!s.in.bcast.valid) return;
      if (!peek(s.cycle + NE_LATENCY, later) || !later.rst_n) return;
      index = vectors.size() - 1;
      v = vectors[index];
      v.ne_checked = 1;
      if (v.hits.size() != 0) begin
        if (!later.ne)
          fail(later.cycle, $sformatf(
               "ne_o low for slot %0d with %0d matches", v.bc.slot, v.hits.size()));
      end else if (!prune_loss(index, 0, 1, later.ne)) begin
        fail(later.cycle, $sformatf(
             "ne_o %0d for slot %0d with no match and loss%s",
             later.ne,
             v.bc.slot,
             loss_choices(
                 index
             )
             ));
      end
    endfunction

    function void finish_vector(int cycle);
      mb_vector v;
      v = vectors.pop_front();
      foreach (v.hits[i]) begin
        v.hits[i].open_holders--;
        v.hits[i].last_done = cycle;
      end
      foreach (cands[k]) void'(cands[k].loss.pop_front());
      dedupe(cycle);
    endfunction

    // A vector with no match and no loss in every state leaves no word
    function void retire_silent_vectors(int cycle);
      while (vectors.size() != 0 && vectors[0].hits.size() == 0 && vectors[0].ne_checked) begin
        foreach (cands[k]) if (cands[k].loss[0] != 0) return;
        finish_vector(cycle);
      end
    endfunction

    function void apply_copy(sample_t s);
      int c;
      c = s.cycle;
      if (!(s.cp_valid && s.in.cp_ready)) return;
      while (1) begin
        mb_vector v;
        if (vectors.size() == 0) begin
          fail(c, "copier output with no queued vector");
          return;
        end
        v = vectors[0];

        // Vector without matches: a marker only when loss is counted
        if (v.hits.size() == 0) begin
          if (s.cp_marker && s.cp_slot == v.bc.slot) begin
            if (s.cp_loss == 0)
              fail(c, $sformatf("marker for slot %0d with no match and no loss", v.bc.slot));
            else if (!prune_loss(0, int'(s.cp_loss), 0, 0))
              fail(c, $sformatf(
                   "slot %0d loss %0d, expected one of%s", v.bc.slot, s.cp_loss, loss_choices(0)));
            hit_cover("marker_loss_only");
            finish_vector(c);
            return;
          end
          if (!prune_loss(0, 0, 0, 0))
            fail(c, $sformatf("no marker for slot %0d, expected loss%s", v.bc.slot, loss_choices(0)
                 ));
          finish_vector(c);
          continue;
        end

        // Matching entries in buffer order, then the marker
        if (v.next_hit < v.hits.size()) begin
          mb_entry e;
          ts_t t;
          e = v.hits[v.next_hit];
          t = out_time(e.t, v.bc.win[e.epoch].base);
          if (s.cp_marker) begin
            fail(c, $sformatf(
                 "marker for slot %0d before entry %0d (T_x %0d, copy %0d of %0d)",
                 s.cp_slot,
                 e.id,
                 e.t,
                 v.next_hit + 1,
                 v.hits.size()
                 ));
            finish_vector(c);
            return;
          end
          if (payload_mask(
                  s.cp_payload
              ) != e.payload || s.cp_t != t || s.cp_epoch != e.epoch || s.cp_slot != v.bc.slot)
            fail(c, $sformatf(
                 "slot %0d copy %0d: got payload %h t %h epoch %0d slot %0d, expected entry %0d payload %h t %h epoch %0d",
                 v.bc.slot,
                 v.next_hit + 1,
                 payload_mask(
                     s.cp_payload
                 ),
                 s.cp_t,
                 s.cp_epoch,
                 s.cp_slot,
                 e.id,
                 e.payload,
                 t,
                 e.epoch
                 ));
          v.next_hit++;
          hit_cover("copy");
          return;
        end
        if (!s.cp_marker) begin
          fail(c, $sformatf(
               "extra copy (payload %h t %h) after the matches of slot %0d",
               payload_mask(
                   s.cp_payload
               ),
               s.cp_t,
               v.bc.slot
               ));
          return;
        end
        if (s.cp_slot != v.bc.slot)
          fail(c, $sformatf("marker slot %0d, expected %0d", s.cp_slot, v.bc.slot));
        if (!prune_loss(0, int'(s.cp_loss), 0, 0))
          fail(c, $sformatf(
               "slot %0d loss %0d, expected one of%s", v.bc.slot, s.cp_loss, loss_choices(0)));
        if (s.cp_loss != 0) hit_cover("marker_with_loss");
        finish_vector(c);
        return;
      end
    endfunction

    function void check_ports(sample_t s);
      int c;
      c = s.cycle;
      if (s.used > depth) fail(c, $sformatf("used_o %0d above DEPTH", s.used));
      if (s.credit) begin
        credits++;
        if (credits > bcasts) fail(c, $sformatf("credit %0d for %0d broadcasts", credits, bcasts));
      end
      if (s.expired) begin
        seen_expired++;
        if (seen_expired > expected_expired)
          fail(c, $sformatf(
               "expired_o pulse %0d with %0d dead unclaimed entries", seen_expired, expected_expired
               ));
      end
      if (have_prev && prev.rst_n && prev.cp_valid && !prev.in.cp_ready) begin
        if (!s.cp_valid || s.cp_marker != prev.cp_marker || s.cp_slot != prev.cp_slot ||
            (!s.cp_marker && (s.cp_payload != prev.cp_payload || s.cp_t != prev.cp_t ||
                              s.cp_epoch != prev.cp_epoch)) ||
            (s.cp_marker && s.cp_loss != prev.cp_loss))
          fail(c, "copier output changed while stalled");
      end
    endfunction

    function void step(sample_t s);
      if (verbose)
        $display(
            "%0d rst %0d wr %0d%0d t %0d e %0d | bc %0d slot %0d c%0d%0d %0d+%0d %0d+%0d | hz %0d%0d %0d %0d | rel %0d%0d | ne %0d cr %0d cp %0d/%0d m %0d s %0d t %h p %h l %0d | ov %0d ex %0d used %0d",
            s.cycle,
            s.rst_n,
            s.in.wr_valid,
            s.in.wr_drop,
            s.in.wr_t,
            s.in.wr_epoch,
            s.in.bcast.valid,
            s.in.bcast.slot,
            s.in.bcast.win[0].claim,
            s.in.bcast.win[1].claim,
            s.in.bcast.win[0].start,
            s.in.bcast.win[0].width,
            s.in.bcast.win[1].start,
            s.in.bcast.win[1].width,
            s.in.horizon.valid[0],
            s.in.horizon.valid[1],
            s.in.horizon.time_x[0],
            s.in.horizon.time_x[1],
            s.in.rel.valid,
            s.in.rel.idx,
            s.ne,
            s.credit,
            s.cp_valid,
            s.in.cp_ready,
            s.cp_marker,
            s.cp_slot,
            s.cp_t,
            s.cp_payload,
            s.cp_loss,
            s.overflow,
            s.expired,
            s.used
        );
      if (!s.rst_n) begin
        if (s.cp_valid || s.credit || s.overflow || s.expired)
          fail(s.cycle, "copier, credit or monitor output active in reset");
        if (!in_reset) reset_state(s.cycle);
        in_reset  = 1;
        have_prev = 0;
        return;
      end
      if (have_now) elapsed += longint'(tsx_t'(s.in.now - last_now));
      last_now = s.in.now;
      have_now = 1;
      if (in_reset) begin
        in_reset = 0;
        first_cycle = s.cycle;
        if (s.used != 0) fail(s.cycle, $sformatf("used_o %0d after reset", s.used));
      end
      retire_entries(s.cycle);
      update_dead(s);
      apply_release(s);
      apply_bcast(s);
      apply_write(s);
      apply_marks(s);
      same_cycle_loss(s);
      check_ne(s);
      apply_copy(s);
      retire_silent_vectors(s.cycle);
      check_ports(s);
      prev = s;
      have_prev = 1;
    endfunction

    // End of a drained run
    function void final_check(int cycle, int used);
      while (vectors.size() != 0) begin
        if (vectors[0].next_hit < vectors[0].hits.size()) begin
          fail(cycle, $sformatf(
               "slot %0d: %0d of %0d matches never copied",
               vectors[0].bc.slot,
               vectors[0].hits.size() - vectors[0].next_hit,
               vectors[0].hits.size()
               ));
        end else if (vectors[0].hits.size() != 0) begin
          fail(cycle, $sformatf("slot %0d: no marker", vectors[0].bc.slot));
        end else if (!prune_loss(0, 0, 0, 0)) begin
          fail(cycle, $sformatf(
               "slot %0d: no marker, expected loss%s", vectors[0].bc.slot, loss_choices(0)));
        end
        finish_vector(cycle);
      end
      if (credits != bcasts)
        fail(cycle, $sformatf("%0d credits for %0d broadcasts", credits, bcasts));
      if (seen_expired != expected_expired)
        fail(
            cycle, $sformatf(
            "expired_o pulsed %0d times, %0d entries died unclaimed", seen_expired, expected_expired
            ));
      if (entries.size() != 0)
        fail(cycle, $sformatf("%0d entries not freed after the drain", entries.size()));
      if (used != 0) fail(cycle, $sformatf("used_o %0d after the drain", used));
    endfunction

    function bit idle();
      return entries.size() == 0 && vectors.size() == 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Stimulus: a small validation table and the hit source
  // ---------------------------------------------------------------------

  typedef struct {
    bit   live;
    int   inst;
    int   latency;
    int   window;
    int   dfe;
    ts_t  base;
    tsx_t first_t;
  } epoch_t;

  typedef struct {
    tsx_t          t;
    logic          epoch;
    payload_bits_t payload;
    logic          drop;
    tsx_t          at;
    bit            timed;
  } write_req_t;

  // Window starts are also kept as unwrapped ticks, which still order
  // correctly once a held window is past half the internal time range
  class mb_window;
    tsx_t start[2];
    longint start_tick[2];
    int width[2];
    int inst[2];
    bit want[2];
    bit marked[2];
    int bcast_cycle = -1;
  endclass

  class mb_stim;
    mb_rng      rng;
    int         depth;
    int         cycle;
    tsx_t       now;
    longint     elapsed;
    epoch_t     ep               [2];
    logic       cur;
    bit         switching;
    longint     switch_tick;
    int         release_cycle         = -1000;
    mb_window   pending          [$];
    mb_window   recent           [$];
    write_req_t writes           [$];
    int         credits               = MATCH_Q_DEPTH;
    int         last_bcast            = -100;
    int         slot;
    longint     last_horizon     [2];
    bit         have_horizon     [2];
    int         errors;
    int         coverage[string];
    int         bcast_count;

    // Knobs
    int         hit_permille          = 0;
    int         val_permille          = 0;
    int         ready_permille        = 1000;
    int         drop_permille         = 0;
    int         switch_permille       = 0;
    int         edge_permille         = 0;
    int         pair_permille         = 0;
    int         jitter_max            = 8;
    bit         hold_bcast;
    bit         stall;
    bit         draining;
    bit         auto_release          = 1;

    function new(int depth_value, longint unsigned seed, tsx_t start_time);
      rng = new(seed);
      depth = depth_value;
      now = start_time;
      elapsed = longint'(start_time);
      cur = 0;
      ep[0] = '{live: 1, inst: 0, latency: 40, window: 10, dfe: 20, base: 0, first_t: 0};
      ep[1] = '{live: 0, inst: 0, latency: 40, window: 10, dfe: 20, base: 0, first_t: 0};
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR stimulus cycle %0d: %s", cycle, msg);
    endfunction

    function void hit_cover(string name);
      if (coverage.exists(name)) coverage[name]++;
      else coverage[name] = 1;
    endfunction

    function void set_epoch(int idx, int latency, int window, int dfe, ts_t base);
      ep[idx].latency = latency;
      ep[idx].window = window;
      ep[idx].dfe = dfe;
      ep[idx].base = base;
      have_horizon[idx] = 0;
    endfunction

    // Everything in flight is lost with the block reset
    function void on_reset();
      pending.delete();
      recent.delete();
      writes.delete();
      credits = MATCH_Q_DEPTH;
      last_bcast = -100;
      have_horizon = '{0, 0};
      if (switching) begin
        ep[!cur].live = 0;
        switching = 0;
      end
    endfunction

    // Tick of a time near now, on the unwrapped count whose low bits are now
    function longint tick_of(tsx_t t);
      return elapsed - longint'(age_of(now, t));
    endfunction

    // Validations
    function mb_window make_window(tsx_t v);
      mb_window w;
      int lead;
      w = new();
      for (int e = 0; e < 2; e++) begin
        lead = ep[e].latency + ep[e].window;
        w.want[e] = ep[e].live;
        w.inst[e] = ep[e].inst;
        w.width[e] = ep[e].window;
        w.start_tick[e] = tick_of(v) - longint'(lead);
        w.start[e] = tsx_t'(w.start_tick[e]);
      end
      return w;
    endfunction

    function void add_validation(tsx_t v);
      pending.push_back(make_window(v));
    endfunction

    // Window of the current epoch starting at start
    function void add_window(tsx_t start);
      add_validation(tsx_add(start, ep[cur].latency + ep[cur].window));
    endfunction

    function bit claims(mb_window w, int e);
      return w.want[e] && ep[e].live && ep[e].inst == w.inst[e];
    endfunction

    function bit complete(mb_window w);
      for (int e = 0; e < 2; e++) begin
        if (!claims(w, e)) continue;
        if (elapsed - (w.start_tick[e] + longint'(w.width[e])) <= longint'(ep[e].dfe)) return 0;
      end
      return 1;
    endfunction

    function bit idle();
      return pending.size() == 0 && writes.size() == 0 && credits == MATCH_Q_DEPTH;
    endfunction

    // Hits
    function void add_write(tsx_t t, logic epoch, payload_bits_t payload, logic drop = 0);
      writes.push_back('{t: t, epoch: epoch, payload: payload, drop: drop, at: 0, timed: 0});
    endfunction

    // A write placed in the cycle whose tick is at
    function void add_write_at(tsx_t at, tsx_t t, logic epoch, payload_bits_t payload);
      writes.push_back('{t: t, epoch: epoch, payload: payload, drop: 0, at: at, timed: 1});
    endfunction

    function payload_bits_t random_payload();
      return payload_bits_t'(rng.next());
    endfunction

    function int pick_age(int dfe);
      int r;
      r = rng.below(10);
      if (r < 3) return 0;
      if (r < 5) return dfe;
      return rng.range(0, dfe);
    endfunction

    function bit random_hit(output write_req_t w);
      int e;
      int oldest;
      int newest;
      e = int'(cur);
      newest = 0;
      oldest = ep[cur].dfe;
      if (switching) begin
        int since;
        since = int'(elapsed - switch_tick);
        if (since < ep[!cur].dfe && rng.chance(400)) begin
          e = int'(!cur);
          newest = since + 1;
          oldest = ep[e].dfe;
        end else if (oldest > since) begin
          oldest = since;
        end
      end
      w.epoch = e[0];
      w.t = tsx_add(now, -rng.range(newest, oldest));
      if (rng.below(2) == 0) w.t = tsx_add(now, -pick_age(oldest));
      if (age_of(now, w.t) < newest || age_of(now, w.t) > oldest)
        w.t = tsx_add(now, -rng.range(newest, oldest));

      // Window edges of a pending validation when they are still legal
      if (pending.size() != 0 && rng.chance(edge_permille)) begin
        mb_window p;
        tsx_t candidate;
        int a;
        p = pending[rng.below(pending.size())];
        if (claims(p, e)) begin
          case (rng.below(
              4
          ))
            0: candidate = tsx_add(p.start[e], -1);
            1: candidate = p.start[e];
            2: candidate = tsx_add(p.start[e], p.width[e]);
            default: candidate = tsx_add(p.start[e], p.width[e] + 1);
          endcase
          a = age_of(now, candidate);
          if (a >= newest && a <= oldest) w.t = candidate;
        end
      end
      w.payload = random_payload();
      w.drop = rng.chance(drop_permille);
      w.timed = 0;
      return 1;
    endfunction

    // Epoch switch at the current tick and release of the old index
    function void switch_epoch(int latency, int window, int dfe, ts_t base);
      logic n;
      n = !cur;
      ep[n].live = 1;
      ep[n].inst++;
      set_epoch(int'(n), latency, window, dfe, base);
      switch_tick = elapsed;
      cur = n;
      switching = 1;
      hit_cover("epoch_switch");
    endfunction

    function void drive_write(ref drive_t d, input write_req_t w);
      d.wr_valid = 1;
      d.wr_t = w.t;
      d.wr_epoch = w.epoch;
      d.wr_payload = w.payload;
      d.wr_drop = w.drop;
    endfunction

    function void force_release(ref drive_t d, input logic idx);
      d.rel.valid = 1;
      d.rel.idx = idx;
      ep[idx].live = 0;
      if (switching && idx != cur) switching = 0;
      release_cycle = cycle;
      hit_cover("release");
    endfunction

    function bit can_switch();
      return !switching && !ep[!cur].live && cycle - release_cycle >= ReleaseGap;
    endfunction

    function longint horizon_of(int e);
      longint h;
      int lead;
      lead = jitter_max + ep[e].latency + ep[e].window;
      h = draining ? elapsed : elapsed - longint'(lead);
      foreach (pending[i])
      if (claims(pending[i], e) && pending[i].start_tick[e] < h) h = pending[i].start_tick[e];
      foreach (recent[i])
      if (claims(recent[i], e) && recent[i].start_tick[e] < h) h = recent[i].start_tick[e];
      return h;
    endfunction

    // Port values of the next cycle
    function drive_t next_cycle(bit active, bit credit_seen);
      drive_t d;
      bit credit_was_empty;
      longint horizon_tick[2];
      int release_wait;
      d = '{default: '0};
      d.cp_ready = 1'b0;
      if (!active) return d;
      cycle++;
      now = tsx_add(now, 1);
      elapsed++;
      d.now = now;
      credit_was_empty = credits == 0;
      if (credit_seen) credits++;
      if (credits > MATCH_Q_DEPTH) begin
        fail("more credits than the match queue holds");
        credits = MATCH_Q_DEPTH;
      end
      while (recent.size() != 0 && recent[0].bcast_cycle + HorizonHold < cycle)
      void'(recent.pop_front());

      // Epoch switch
      if (switch_permille != 0 && can_switch() && rng.chance(switch_permille))
        switch_epoch(rng.range(0, 120), rng.range(0, 40), rng.range(0, 40), rng.chance(500
                     ) ? ep[cur].base : ts_t'(rng.next()));

      // Validation arrivals
      if (!draining && rng.chance(val_permille) && pending.size() < NUM_SLOTS) begin
        tsx_t v;
        v = tsx_add(now, -rng.range(0, jitter_max));
        add_validation(v);
        if (rng.chance(pair_permille) && pending.size() < NUM_SLOTS) begin
          add_validation(v);
          hit_cover("same_tick_pair");
        end
      end

      // Far marks, as the table sends them when a window start is FAR_AGE
      // ticks old. A pending window takes its slot at its broadcast, so its
      // place in the queue names it.
      foreach (pending[i]) begin
        for (int e = 0; e < 2; e++) begin
          if (claims(pending[i], e) && elapsed - pending[i].start_tick[e] == longint'(FAR_AGE)) begin
            d.bcast.far_mark[(slot + i) % NUM_SLOTS][e] = 1'b1;
            pending[i].marked[e] = 1;
          end
        end
      end

      // Broadcast, strictly in order, credit and spacing permitting
      if (!hold_bcast && pending.size() != 0 && credits > 0 &&
          cycle - last_bcast >= BcastSpacing && complete(
              pending[0]
          )) begin
        mb_window w;
        w = pending.pop_front();
        d.bcast.valid = 1;
        d.bcast.slot = SLOT_W'(slot);
        slot = (slot + 1) % NUM_SLOTS;
        for (int e = 0; e < 2; e++) begin
          if (claims(w, e)) begin
            d.bcast.win[e].claim = 1;
            // The table marks a start far one cycle before a broadcast can show it
            d.bcast.win[e].far_past = elapsed - w.start_tick[e] > longint'(FAR_AGE);
            if (d.bcast.win[e].far_past && !w.marked[e])
              fail($sformatf("far window of index %0d without its far mark", e));
            d.bcast.win[e].start = w.start[e];
            d.bcast.win[e].width = WIN_W'(w.width[e]);
            d.bcast.win[e].base = ep[e].base;
          end else begin
            // Fields of an unclaimed index carry noise
            d.bcast.win[e].claim = 0;
            d.bcast.win[e].start = tsx_t'(rng.next());
            d.bcast.win[e].width = WIN_W'(rng.next());
            d.bcast.win[e].base  = ts_t'(rng.next());
          end
        end
        if (cycle - last_bcast == BcastSpacing) hit_cover("bcast_four_apart");
        if (credit_seen && credit_was_empty) hit_cover("bcast_on_returned_credit");
        last_bcast = cycle;
        credits--;
        if (credits == 0) hit_cover("bcast_at_credit_limit");
        w.bcast_cycle = cycle;
        recent.push_back(w);
        bcast_count++;
      end

      // Horizon, never ahead of a window still to be matched
      for (int e = 0; e < 2; e++) begin
        horizon_tick[e] = elapsed;
        if (!ep[e].live) continue;
        horizon_tick[e] = horizon_of(e);
        d.horizon.valid[e] = 1;
        d.horizon.time_x[e] = tsx_t'(horizon_tick[e]);
        d.horizon.far_past[e] = elapsed - horizon_tick[e] >= longint'(FAR_AGE);
        if (d.horizon.far_past[e]) hit_cover("far_horizon");
        if (have_horizon[e] && horizon_tick[e] < last_horizon[e])
          fail($sformatf("horizon of index %0d moved back", e));
        last_horizon[e] = horizon_tick[e];
        have_horizon[e] = 1;
      end

      // Release of the old index once it cannot be claimed or receive hits
      release_wait = ep[!cur].dfe + ReleaseGap;
      if (switching && auto_release && elapsed - switch_tick > longint'(release_wait) &&
          switch_tick - 1 < horizon_tick[!cur])
        force_release(d, !cur);

      // Hit
      if (writes.size() != 0 && (!writes[0].timed || writes[0].at == now)) begin
        write_req_t w;
        w = writes.pop_front();
        drive_write(d, w);
        if (!ep[w.epoch].live) fail("directed write to an index that is not live");
      end else if (writes.size() == 0 && !draining && rng.chance(hit_permille)) begin
        write_req_t w;
        void'(random_hit(w));
        drive_write(d, w);
      end
      if (d.wr_valid && !d.wr_drop) begin
        if (age_of(now, d.wr_t) < 0 || age_of(now, d.wr_t) > ep[d.wr_epoch].dfe)
          fail($sformatf("write T_x %0d outside the late limit at %0d", d.wr_t, now));
      end

      // Copier backpressure
      d.cp_ready = !stall && rng.chance(ready_permille);
      return d;
    endfunction
  endclass

endpackage
