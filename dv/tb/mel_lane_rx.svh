// Receiver for the output lanes

class mel_lane_rx;

  typedef struct {
    logic [63:0] payload;
    bit          align;
    int          lane_field;
    int          count_field;
    int          seq;
    longint      strobe_tick;
  } rx_block_t;

  // Per-lane state
  logic      [ 57:0] history         [NUM_LANES];
  rx_block_t         pending         [NUM_LANES] [$];
  int                data_since_align[NUM_LANES];

  // Striped stream
  int                lane_count;
  int                next_lane;
  int                next_seq;
  bit                seen_align;
  longint            data_blocks;
  bit                change_pending;
  longint            lane_changes;

  // Strobe ticks of the last blocks of the striped stream, data and alignment
  localparam int BlockHistory = 16;
  longint            stream_blocks;
  longint            block_strobe    [BlockHistory];

  // Word assembly
  logic      [127:0] bits;
  int                bit_count;
  rx_word_t          words           [        $];

  // Statistics
  longint            align_rounds;
  longint            idle_blocks;
  longint            filler_words;

  string             error;

  function new();
    reset();
    align_rounds = 0;
    idle_blocks  = 0;
    filler_words = 0;
    lane_changes = 0;
  endfunction

  function void reset();
    for (int l = 0; l < NUM_LANES; l++) begin
      history[l] = '0;
      pending[l].delete();
      data_since_align[l] = 0;
    end
    lane_count = 1;
    next_lane = 0;
    next_seq = 0;
    seen_align = 0;
    data_blocks = 0;
    stream_blocks = 0;
    change_pending = 0;
    bits = '0;
    bit_count = 0;
    words.delete();
    error = "";
  endfunction

  function void flag(string message);
    if (error == "") error = message;
  endfunction

  // Descramble without touching the history, for a look at a block not taken
  function automatic logic [63:0] peek(int lane, logic [65:0] block);
    logic [57:0] h;
    logic [63:0] payload;
    h = history[lane];
    for (int i = 0; i < 64; i++) begin
      payload[i] = block[i+2] ^ h[38] ^ h[57];
      h = {h[56:0], block[i+2]};
    end
    return payload;
  endfunction

  function automatic logic [63:0] descramble(int lane, logic [65:0] block);
    logic [63:0] payload;
    payload = peek(lane, block);
    for (int i = 0; i < 64; i++) history[lane] = {history[lane][56:0], block[i+2]};
    return payload;
  endfunction

  function automatic bit is_idle(logic [65:0] block, logic [63:0] payload);
    return block[1:0] == SYNC_HDR_CTRL && payload == {56'd0, BT_IDLE};
  endfunction

  // A block taken by a strobe while the block is out of reset
  function void take(int lane, logic [65:0] block, longint tick);
    logic [63:0] payload;
    rx_block_t entry;

    payload = descramble(lane, block);

    // Sync header and control format
    if (block[1:0] != SYNC_HDR_DATA && block[1:0] != SYNC_HDR_CTRL) begin
      flag($sformatf("lane %0d tick %0d: illegal sync header %b", lane, tick, block[1:0]));
      return;
    end
    entry.payload = payload;
    entry.strobe_tick = tick;
    entry.align = 0;
    if (block[1:0] == SYNC_HDR_CTRL) begin
      if (payload[7:0] == BT_IDLE) begin
        if (payload[63:8] != '0)
          flag($sformatf("lane %0d tick %0d: idle block payload %h", lane, tick, payload));
        idle_blocks++;
        return;
      end
      if (payload[7:0] != BT_ALIGN) begin
        flag($sformatf("lane %0d tick %0d: unknown control block type %h", lane, tick, payload[7:0]
             ));
        return;
      end
      entry.align = 1;
      entry.lane_field = int'(payload[15:8]);
      entry.count_field = int'(payload[23:16]);
      entry.seq = int'(payload[39:24]);
      if (payload[63:40] != '0 || entry.lane_field != lane || entry.count_field > 3)
        flag($sformatf("lane %0d tick %0d: bad alignment block %h", lane, tick, payload));
      data_since_align[lane] = 0;
    end else begin
      data_since_align[lane]++;
      if (data_since_align[lane] > ALIGN_PERIOD_BLOCKS - 1)
        flag($sformatf(
             "lane %0d tick %0d: %0d data blocks without an alignment block",
             lane,
             tick,
             data_since_align[lane]
             ));
    end
    pending[lane].push_back(entry);
    destripe();
  endfunction

  function void destripe();
    rx_block_t entry;
    int round_lanes;
    bit ready;

    forever begin
      if (pending[next_lane].size() == 0) return;
      entry = pending[next_lane][0];

      // Data block
      if (!entry.align) begin
        if (!seen_align) begin
          flag($sformatf(
               "lane %0d tick %0d: data block before the first alignment round",
               next_lane,
               entry.strobe_tick
               ));
          void'(pending[next_lane].pop_front());
          continue;
        end
        void'(pending[next_lane].pop_front());
        data_blocks++;
        count_block(entry.strobe_tick);
        unpack(entry.payload, entry.strobe_tick);
        next_lane = (next_lane + 1) % lane_count;
        continue;
      end

      // Alignment round, taken once every lane of the round has its block
      round_lanes = lane_count > entry.count_field + 1 ? lane_count : entry.count_field + 1;
      ready = 1;
      for (int l = 0; l < round_lanes; l++) if (pending[l].size() == 0) ready = 0;
      if (!ready) return;
      for (int l = 0; l < round_lanes; l++) begin
        rx_block_t other;
        other = pending[l].pop_front();
        count_block(other.strobe_tick);
        if (!other.align || other.seq != entry.seq || other.count_field != entry.count_field)
          flag($sformatf(
               "lane %0d tick %0d: alignment round of sequence %0d incomplete",
               l,
               other.strobe_tick,
               entry.seq
               ));
      end
      if (entry.seq != next_seq)
        flag(
            $sformatf(
            "tick %0d: alignment sequence %0d, expected %0d", entry.strobe_tick, entry.seq, next_seq
            ));
      if (data_blocks % 3 != 0)
        flag($sformatf(
             "tick %0d: alignment round inside a word group (%0d data blocks)",
             entry.strobe_tick,
             data_blocks
             ));
      next_seq   = (entry.seq + 1) % 65536;
      seen_align = 1;
      align_rounds++;
      if (entry.count_field + 1 != lane_count) begin
        change_pending = 1;
        lane_changes++;
      end
      lane_count = entry.count_field + 1;
      next_lane  = 0;
    end
  endfunction

  function void count_block(longint tick);
    block_strobe[int'(stream_blocks % longint'(BlockHistory))] = tick;
    stream_blocks++;
  endfunction

  // The framer takes a word in cycle w, whose last bit block k carries, with
  // w <= s_k - 3, and the eleventh latest strobe of the blocks before block k
  // in the striped stream is before w (Output lanes, Words at the lanes).
  // take_first uses the strobe of block k - 11 in the striped stream instead,
  // which can be later than w after the lane count drops while a lane above
  // the new count is stalled, because that lane can still hold blocks from
  // far back in the stream.
  function void unpack(logic [63:0] payload, longint tick);
    rx_word_t item;
    longint block;
    bits[bit_count+:64] = payload;
    bit_count += 64;
    block = stream_blocks - 1;
    while (bit_count >= WORD_W) begin
      item.word = bits[WORD_W-1:0];
      item.strobe_tick = tick;
      item.take_first = block >= 11 ? block_strobe[int'((block - 11) % longint'(BlockHistory))] + 1 : -1;
      item.take_last = tick - 3;
      item.lanes = lane_count;
      item.after_change = 0;
      bits = bits >> WORD_W;
      bit_count -= WORD_W;
      if (item.word == '0) begin
        filler_words++;
        continue;
      end
      if (item.word[WORD_W-1-:4] == WT_FILLER)
        flag($sformatf("tick %0d: filler word %h with non-zero bits", tick, item.word));
      item.after_change = change_pending;
      change_pending = 0;
      words.push_back(item);
    end
  endfunction

endclass
