// Melodica-ROC shared widths, fields, records and configuration
package mel_pkg;

  // Array size
  localparam int unsigned NUM_DC_MAX = 64;
  localparam int unsigned NUM_SG_MAX = 8;
  localparam int unsigned NUM_SRC_MAX = NUM_DC_MAX + NUM_SG_MAX;
  localparam int unsigned SRC_W = 7;
  localparam int unsigned STRIPS_PER_SG = 32;
  localparam int unsigned PIXELS_PER_DC = 256;

  // Time
  // Ports and output words carry 16-bit timestamps. Inside the block every
  // stored time is an 18-bit count of a free-running tick counter that a
  // timestamp reset never touches, so nothing needs rebasing. A time that
  // can wait behind stalled lanes is marked far once it is FAR_AGE ticks old
  // and from then on counts as older than every time that is not far, so its
  // meaning survives the wrap of the modular compare. Entries and drop
  // records turn far ENTRY_FAR_AGE ticks after their time, later than slot
  // times and the horizon, so a far entry is older than any window start or
  // horizon that still reaches a source as not far.
  localparam int unsigned TS_W = 16;
  localparam int unsigned TSX_W = 18;
  localparam int unsigned EPOCH_NUM_W = 8;
  localparam int unsigned LAT_W = 12;
  localparam int unsigned WIN_W = 10;
  localparam int unsigned DFE_W = 10;
  localparam int unsigned COMP_W = 10;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned SLICE_W = 11;
  localparam int unsigned SELF_DELAY_W = 13;
  localparam int unsigned HOLDOFF_W = 10;
  localparam int unsigned L2_HOLD_W = 12;
  localparam int unsigned FAR_AGE = 2 ** 16;
  localparam int unsigned ENTRY_FAR_AGE = FAR_AGE + 2 ** 10;

  // Hot pixels
  // The rate interval is 2^(HOT_INTERVAL_BASE + HOT_INTERVAL) cycles, with
  // HOT_INTERVAL stored no higher than HOT_INTERVAL_MAX.
  localparam int unsigned HOT_LIMIT_W = 4;
  localparam int unsigned HOT_INTERVAL_W = 4;
  localparam int unsigned HOT_INTERVAL_BASE = 10;
  localparam int unsigned HOT_INTERVAL_MAX = 10;
  localparam int unsigned HOT_CNT_W = 4;
  localparam int unsigned HOT_PERIOD_W = HOT_INTERVAL_BASE + HOT_INTERVAL_MAX + 1;

  // Fine time
  // A pixel hit's time is T + F/16 ticks. Each region of REGION_PIXELS pixels
  // (one mask word) has an offset in 1/16 tick per epoch bank, and an epoch
  // with FINE_EN set keeps OFF_MARGIN ticks of margin for the correction.
  localparam int unsigned FINE_W = 4;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned OFF_MARGIN = 8;
  localparam int unsigned REGION_PIXELS = 16;
  localparam int unsigned REGIONS_PER_DC = 16;
  localparam int unsigned REGION_W = 4;

  typedef logic [TS_W-1:0] ts_t;
  typedef logic [TSX_W-1:0] tsx_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;

  // Fixed pipeline depths of the specification
  // M_IN bounds the ticks from a hit's last legal acceptance (T + D_fe) until
  // it can be matched, for pixels and strips alike. Strip clusters close
  // CLUSTER_CLOSE ticks after T + D_fe and drain into the buffer within the
  // rest of M_IN.
  localparam int unsigned M_IN = 16;
  localparam int unsigned CLUSTER_CLOSE = 4;
  localparam int unsigned MIN_SWITCH_LEAD = 64;
  localparam int unsigned DFE_DEFAULT = 320;
  localparam int unsigned TIME_LEAD = 1;

  // Hit fields
  localparam int unsigned TOT_W = 8;
  localparam int unsigned PIX_ADDR_W = 8;
  localparam int unsigned STRIP_IDX_W = 5;

  // Buffers and queues
  localparam int unsigned DC_DEPTH = 32;
  localparam int unsigned SG_DEPTH = 64;
  localparam int unsigned MATCH_Q_DEPTH = 2;
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned DROP_RECS_PER_EPOCH = 2;
  localparam int unsigned CLUSTER_TABLE_SIZE = 8;
  localparam int unsigned LOSS_CNT_W = 16;

  // Validations
  localparam int unsigned NUM_SLOTS = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned EVT_NUM_W = 16;
  localparam int unsigned RUN_CNT_W = 16;
  localparam int unsigned HIT_CAP = 255;
  localparam int unsigned HIT_CNT_W = 8;
  localparam int unsigned NE_LATENCY = 4;

  // Output
  localparam int unsigned WORD_W = 48;
  localparam int unsigned BLOCK_W = 66;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANE_STROBE_PERIOD = 16;
  localparam int unsigned ALIGN_PERIOD_BLOCKS = 1024;

  // Monitor
  localparam int unsigned CNT_W = 24;
  localparam int unsigned SVC_GROUP_SOURCES = 8;

  // Registers
  localparam int unsigned REG_ADDR_W = 8;
  localparam int unsigned REG_DATA_W = 16;
  localparam int unsigned MASK_WORD_W = 16;
  localparam int unsigned MASK_WADDR_W = 4;

  // Command line
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned CRC_W = 4;
  localparam logic [7:0] SYNC_PAYLOAD = 8'h73;
  localparam logic [7:0] IDLE_PAYLOAD = 8'hBC;
  localparam logic [3:0] CRC_XOR = 4'hF;
  localparam int unsigned LOCK_SYNCS = 4;
  localparam int unsigned UNLOCK_ERRORS = 4;

  // Modes
  typedef enum logic [1:0] {
    MODE_VALIDATED   = 2'd0,
    MODE_TRIGGERLESS = 2'd1,
    MODE_SELF        = 2'd2,
    MODE_OFF         = 2'd3
  } mode_e;

  // Validation kinds
  typedef enum logic [1:0] {
    KIND_VALIDATE = 2'd0,
    KIND_SELF     = 2'd1,
    KIND_SLICE    = 2'd2,
    KIND_NONE     = 2'd3
  } kind_e;

  // VALIDATE sources
  localparam logic VSRC_GAMMA = 1'b0;
  localparam logic VSRC_FOCAL = 1'b1;

  // Command opcodes
  typedef enum logic [2:0] {
    OP_IDLE         = 3'd0,
    OP_SYNC         = 3'd1,
    OP_TS_RESET     = 3'd2,
    OP_EPOCH_SWITCH = 3'd3,
    OP_REG_WRITE    = 3'd4,
    OP_REG_READ     = 3'd5,
    OP_REJECT       = 3'd6,
    OP_DATA         = 3'd7
  } opcode_e;

  // Output word types
  typedef enum logic [3:0] {
    WT_FILLER   = 4'h0,
    WT_HEADER   = 4'h1,
    WT_PIXEL    = 4'h2,
    WT_STRIP    = 4'h3,
    WT_LOSS     = 4'h4,
    WT_TRAILER  = 4'h5,
    WT_RUN      = 4'h6,
    WT_SVC_HEAD = 4'h8,
    WT_SVC_DATA = 4'h9,
    WT_REG_READ = 4'hA
  } word_type_e;

  // Run reason flags
  localparam int unsigned RUN_FLAG_W = 3;
  localparam int unsigned RUN_FULL = 0;
  localparam int unsigned RUN_LOST = 1;
  localparam int unsigned RUN_NO_EPOCH = 2;

  // Trailer flags
  localparam int unsigned TRL_FLAG_W = 4;
  localparam int unsigned TRL_TRUNCATED = 3;
  localparam int unsigned TRL_OVERFLOW = 2;

  // 64b/66b
  localparam logic [1:0] SYNC_HDR_DATA = 2'b01;
  localparam logic [1:0] SYNC_HDR_CTRL = 2'b10;
  localparam logic [7:0] BT_IDLE = 8'h1E;
  localparam logic [7:0] BT_ALIGN = 8'h4B;
  localparam logic [BLOCK_W-1:0] IDLE_BLOCK = {56'd0, BT_IDLE, SYNC_HDR_CTRL};

  // ---------------------------------------------------------------------
  // Front-end buses
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic [PIX_ADDR_W-1:0]        addr;
    logic                         epoch_idx;
    ts_t                          t;
    fine_t                        fine;
    logic [TOT_W-1:0]             tot;
  } col_hit_t;

  typedef struct packed {
    logic [STRIP_IDX_W-1:0]       strip;
    logic                         epoch_idx;
    ts_t                          t;
    logic [TOT_W-1:0]             tot;
  } strip_hit_t;

  // ---------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    word_type_e                   wtype;
    kind_e                        kind;
    logic                         vsrc;
    logic                         rsvd;
    logic [EPOCH_NUM_W-1:0]       epoch_num;
    logic [EVT_NUM_W-1:0]         evt_num;
    ts_t                          v;
  } header_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    logic [SRC_W-1:0]             src;
    logic [PIX_ADDR_W-1:0]        addr;
    logic                         epoch_idx;
    fine_t                        fine;
    logic [TOT_W-1:0]             tot;
    ts_t                          t;
  } pixel_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    logic [SRC_W-1:0]             src;
    logic [STRIP_IDX_W-1:0]       first;
    logic [STRIP_IDX_W-1:0]       last;
    logic                         epoch_idx;
    logic [1:0]                   rsvd;
    logic [TOT_W-1:0]             tot;
    ts_t                          t;
  } strip_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    logic [SRC_W-1:0]             src;
    logic [4:0]                   rsvd;
    logic [LOSS_CNT_W-1:0]        overflow;
    logic [LOSS_CNT_W-1:0]        truncated;
  } loss_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    logic [TRL_FLAG_W-1:0]        flags;
    logic [HIT_CNT_W-1:0]         hits_sent;
    logic [EVT_NUM_W-1:0]         evt_num;
    logic [15:0]                  hits_matched;
  } trailer_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    kind_e                        kind;
    logic [RUN_FLAG_W-1:0]        flags;
    logic                         rejected;
    logic [5:0]                   rsvd;
    logic [EVT_NUM_W-1:0]         first;
    logic [RUN_CNT_W-1:0]         count;
  } run_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    logic [3:0]                   group;
    logic [7:0]                   words;
    logic [15:0]                  rsvd;
    logic [15:0]                  seq;
  } svc_head_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    logic [43:0]                  bits;
  } svc_data_word_t;

  typedef struct packed {
    word_type_e                   wtype;
    logic [3:0]                   rsvd0;
    logic [REG_ADDR_W-1:0]        addr;
    logic [14:0]                  rsvd1;
    logic                         invalid;
    logic [REG_DATA_W-1:0]        data;
  } reg_read_word_t;

  // ---------------------------------------------------------------------
  // Configuration: one struct, two epoch banks plus global fields
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic [LAT_W-1:0]             latency;
    logic [WIN_W-1:0]             window;
    mode_e                        mode;
    logic [1:0]                   lanes_m1;
    logic [DFE_W-1:0]             dfe;
    logic [SLICE_W-1:0]           slice_len;
    logic [SELF_DELAY_W-1:0]      self_delay;
    logic [HOLDOFF_W-1:0]         self_holdoff;
    logic                         fine_en;
  } epoch_cfg_t;

  typedef struct packed {
    logic [COMP_W-1:0]            comp_gamma;
    logic [COMP_W-1:0]            comp_focal;
    logic [15:0]                  svc_interval;
    logic [15:0]                  svc_max_defer;
    logic [L2_HOLD_W-1:0]         l2_hold;
    logic [HOT_LIMIT_W-1:0]       hot_limit;
    logic [HOT_INTERVAL_W-1:0]    hot_interval;
  } global_cfg_t;

  typedef struct packed {
    global_cfg_t                  glb;
    epoch_cfg_t [1:0]             bank;
  } cfg_t;

  localparam epoch_cfg_t EPOCH_CFG_DEFAULT = '{
    latency:      LAT_W'(4095),
    window:       WIN_W'(332),
    mode:         MODE_VALIDATED,
    lanes_m1:     2'd0,
    dfe:          DFE_W'(DFE_DEFAULT),
    slice_len:    SLICE_W'(512),
    self_delay:   SELF_DELAY_W'(4200),
    self_holdoff: HOLDOFF_W'(64),
    fine_en:      1'b0
  };

  localparam global_cfg_t GLOBAL_CFG_DEFAULT = '{
    comp_gamma:    COMP_W'(0),
    comp_focal:    COMP_W'(0),
    svc_interval:  16'd0,
    svc_max_defer: 16'd4096,
    l2_hold:       L2_HOLD_W'(0),
    hot_limit:     HOT_LIMIT_W'(0),
    hot_interval:  HOT_INTERVAL_W'(0)
  };

  localparam cfg_t CFG_DEFAULT = '{
    glb:  GLOBAL_CFG_DEFAULT,
    bank: '{EPOCH_CFG_DEFAULT, EPOCH_CFG_DEFAULT}
  };

  // ---------------------------------------------------------------------
  // Time and epochs, fanned out from the timebase
  // ---------------------------------------------------------------------

  // Fields lead real time by TIME_LEAD ticks, so a unit that registers them
  // once on entry sees the current tick.
  typedef struct packed {
    tsx_t                         now;
    logic                         cur_idx;
    logic [1:0]                   live;
    logic [1:0][TS_W-1:0]         ts;
    logic [1:0][TS_W-1:0]         base;
    logic [1:0][EPOCH_NUM_W-1:0]  epoch_num;
  } time_info_t;

  // Epoch control from the reconfiguration unit
  typedef struct packed {
    logic                         toggle;
    logic                         ts_reset;
    logic                         release_valid;
    logic                         release_idx;
    logic                         shadow_lock;
    // Release decided, from two cycles before release_valid through it
    logic                         releasing;
  } epoch_ctl_t;

  // ---------------------------------------------------------------------
  // Command decoder outputs
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic                         valid;
    logic                         vsrc;
    logic [PHASE_W-1:0]           phase;
    logic [TAG_W-1:0]             tag;
    logic [TAG_W-1:0]             lost_cnt;
    tsx_t                         stamp;
  } cmd_val_t;

  typedef struct packed {
    logic                         valid;
    logic                         write;
    logic [REG_ADDR_W-1:0]        addr;
    logic [REG_DATA_W-1:0]        data;
  } reg_req_t;

  typedef struct packed {
    logic                         switch_valid;
    ts_t                          switch_at;
    logic                         ts_reset;
  } cmd_epoch_t;

  // Second-level reject of a VALIDATE tag
  typedef struct packed {
    logic                         valid;
    logic [TAG_W-1:0]             tag;
  } cmd_rej_t;

  typedef struct packed {
    logic                         crc;
    logic                         bad_opcode;
    logic                         broken;
    logic                         lock_loss;
  } cmd_err_t;

  // Validation request toward the table, after compensation
  typedef struct packed {
    logic                         valid;
    logic                         vsrc;
    logic [TAG_W-1:0]             tag;
    logic [TAG_W-1:0]             lost_cnt;
    tsx_t                         v;
    ts_t                          v_ts;
  } val_req_t;

  // ---------------------------------------------------------------------
  // Broadcast, horizon and source returns
  // ---------------------------------------------------------------------

  // Window of one epoch index: hit matches when (t - start) mod 2^18 <= width
  // and the hit is not far unless the start is far too (far_past)
  typedef struct packed {
    logic                         claim;
    logic                         far_past;
    tsx_t                         start;
    logic [WIN_W-1:0]             width;
    ts_t                          base;
  } epoch_win_t;

  // A broadcast also carries, in any cycle, the window starts that the table
  // marks far in that cycle, one bit per slot and epoch index
  typedef struct packed {
    logic                         valid;
    logic [SLOT_W-1:0]            slot;
    epoch_win_t [1:0]             win;
    logic [NUM_SLOTS-1:0][1:0]    far_mark;
  } bcast_t;

  // Windows of one slot, a claim, start and width per epoch index
  typedef struct packed {
    logic [1:0]                   claim;
    tsx_t [1:0]                   start;
    logic [1:0][WIN_W-1:0]        width;
  } slot_win_t;

  // Hits of an epoch index older than the horizon can no longer be claimed.
  // A far horizon lies FAR_AGE ticks or more in the past, and then no entry
  // of that index expires by its time.
  typedef struct packed {
    logic [1:0]                   valid;
    logic [1:0]                   far_past;
    logic [1:0][TSX_W-1:0]        time_x;
  } horizon_t;

  // Per-source configuration derived from the banks
  typedef struct packed {
    logic [1:0]                   live;
    logic [1:0][DFE_W-1:0]        dfe;
    logic [1:0]                   fine_en;
  } src_cfg_t;

  // Rate interval start toward the double columns: every pixel count clears,
  // and hits accepted from this cycle on are judged against this limit
  typedef struct packed {
    logic                         clear;
    logic [HOT_LIMIT_W-1:0]       limit;
  } hot_tick_t;

  // Epoch release toward the sources
  typedef struct packed {
    logic                         valid;
    logic                         idx;
  } release_t;

  // Readout queue word: formatted hit word, or the slot's closing marker
  // whose low bits carry the overflow count
  typedef struct packed {
    logic                         marker;
    logic [SLOT_W-1:0]            slot;
    word_t                        word;
  } rq_word_t;

  // Monitor events of one source
  typedef struct packed {
    logic                         accepted;
    logic                         overflow;
    logic                         expired;
    logic                         late;
    logic                         masked;
    logic                         no_epoch;
    logic                         hot;
    logic                         hot_set;
  } src_evt_t;

  // Mask bus
  typedef struct packed {
    logic                         valid;
    logic                         write;
    logic [SRC_W-1:0]             src;
    logic                         hot;
    logic                         offset;
    logic                         bank;
    logic [MASK_WADDR_W-1:0]      waddr;
    logic [MASK_WORD_W-1:0]       data;
  } mask_req_t;

  typedef struct packed {
    logic                         valid;
    logic [MASK_WORD_W-1:0]       data;
  } mask_rsp_t;

  // ---------------------------------------------------------------------
  // Slots toward the event builder
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic                         valid;
    logic [EVT_NUM_W-1:0]         first;
    logic [RUN_CNT_W-1:0]         count;
    logic [RUN_FLAG_W-1:0]        flags;
  } run_t;

  typedef struct packed {
    logic                         valid;
    logic [SLOT_W-1:0]            slot;
    logic                         run_only;
    logic                         rejected;
    kind_e                        kind;
    logic                         vsrc;
    logic [EPOCH_NUM_W-1:0]       epoch_num;
    logic [EVT_NUM_W-1:0]         evt_num;
    ts_t                          v_ts;
    logic [1:0]                   lanes_m1;
    logic [NUM_SRC_MAX-1:0]       nonempty;
    run_t [2:0]                   runs;
  } slot_info_t;

  // Builder output toward the framer
  typedef struct packed {
    word_t                        word;
    logic                         sop;
    logic                         eop;
    logic                         lanes_valid;
    logic [1:0]                   lanes_m1;
  } evt_word_t;

  // Service frame word toward the framer
  typedef struct packed {
    word_t                        word;
    logic                         sof;
    logic                         eof;
  } svc_word_t;

  // Truncation report from the builder to the monitor
  typedef struct packed {
    logic                         valid;
    logic [SRC_W-1:0]             src;
    logic [LOSS_CNT_W-1:0]        count;
  } trunc_evt_t;

  // Global event pulses toward the monitor
  typedef struct packed {
    logic                         validation;
    logic                         busy;
    logic [TAG_W-1:0]             lost;
    logic                         reject_taken;
    logic                         reject_late;
    logic                         reject_unmatched;
  } glb_evt_t;

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  // Epochs alternate between the two indices and are numbered in order, so
  // each new epoch on an index adds two to its number and flips this bit.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic epoch_turn(logic [EPOCH_NUM_W-1:0] num);
    return num[1];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // a is strictly before b on the 18-bit internal timeline
  function automatic logic tsx_before(tsx_t a, tsx_t b);
    tsx_t d;
    d = b - a;
    return (d != '0) && !d[TSX_W-1];
  endfunction

  // t lies in [start, start + width] on the internal timeline
  function automatic logic tsx_in_window(tsx_t t, tsx_t start, logic [WIN_W-1:0] width);
    tsx_t d;
    d = t - start;
    return (d[TSX_W-1:WIN_W] == '0) && (d[WIN_W-1:0] <= width);
  endfunction

  // CRC-4, x^4 + x + 1, initial value zero, over the 12 upper frame bits MSB
  // first, sent inverted. The inversion keeps a shifted frame that has leading
  // zeros from passing the check.
  function automatic logic [CRC_W-1:0] crc4(logic [FRAME_W-CRC_W-1:0] data);
    logic [CRC_W-1:0] c;
    logic fb;
    c = '0;
    for (int i = FRAME_W - CRC_W - 1; i >= 0; i--) begin
      fb = c[3] ^ data[i];
      c = {c[2:0], 1'b0} ^ (fb ? 4'b0011 : 4'b0000);
    end
    return c ^ CRC_XOR;
  endfunction

endpackage
