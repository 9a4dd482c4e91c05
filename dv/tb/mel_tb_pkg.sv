// Testbench types and the reference model's DPI-C interface
package mel_tb_pkg;
  import mel_pkg::*;

  // Reference model
  import "DPI-C" function void mel_model_reset(
    input int num_dc,
    input int num_sg
  );
  import "DPI-C" function void mel_model_cmd_bit(
    input longint tick,
    input int bit_value
  );
  import "DPI-C" function void mel_model_hit(
    input longint tick,
    input int src,
    input int addr_or_strip,
    input int epoch_idx,
    input int t,
    input int tot,
    input int fine
  );
  import "DPI-C" function void mel_model_prompt(
    input longint tick,
    input int group,
    input int bits
  );
  import "DPI-C" function int mel_model_time_bus_seen(
    input longint tick,
    input int bus
  );
  import "DPI-C" function void mel_model_advance(input longint tick);
  import "DPI-C" function int mel_model_next_word(output longint word);
  import "DPI-C" function void mel_model_finish();

  // Stream checker
  import "DPI-C" function void mel_check_config(input int exact);
  import "DPI-C" function int mel_check_word(input longint word);
  import "DPI-C" function int mel_check_end();
  import "DPI-C" function string mel_check_message();
  import "DPI-C" function int mel_check_stat(input int which);

  // Slots against service frames
  import "DPI-C" function void mel_check_placements();
  import "DPI-C" function longint mel_check_next_wait();

  // Monitor counters against the model
  import "DPI-C" function void mel_check_counter_sum(
    input int index,
    input longint sum
  );
  import "DPI-C" function void mel_check_counter_snapshot();
  import "DPI-C" function int mel_check_counters(input int final_check);
  import "DPI-C" function void mel_check_counter_bound();
  import "DPI-C" function int mel_check_counter_bound_sums(input longint built_by);

  // Lane count of an epoch as the model configured it, or -1
  import "DPI-C" function int mel_tb_epoch_lanes(input int epoch_num);

  // Model tick at which a slice was placed in the table, or -1
  import "DPI-C" function longint mel_tb_slice_placed(
    input int epoch_num,
    input int v_ts
  );

  // Windows of the event the checker matched last, flag bits as in mel_tb_dpi.c
  import "DPI-C" function int mel_tb_event_windows();

  // REJECT cases the checker has resolved, bits as in mel_tb_dpi.c
  import "DPI-C" function int mel_tb_reject_cases();

  // Hot-pixel cases the model has resolved since its last reset, bits as in mel_tb_dpi.c
  import "DPI-C" function int mel_tb_hot_cases();

  // Checker counters, as numbered in the model header
  localparam int STAT_WORDS = 0;
  localparam int STAT_EVENTS = 1;
  localparam int STAT_HITS = 2;
  localparam int STAT_EXPECTED_HITS = 3;
  localparam int STAT_MISSING_HITS = 4;
  localparam int STAT_OVERFLOW = 5;
  localparam int STAT_TRUNCATED = 6;
  localparam int STAT_RUNS = 7;
  localparam int STAT_ERRORS = 10;
  localparam int STAT_LATENCY_P99 = 12;

  // Stimulus records
  typedef struct {
    longint tick;
    longint seq;
    int     source;
    int     index;
    int     tot;
    int     extra;
    int     fine;
  } particle_t;

  typedef struct {
    longint tick;
    longint cycles;
  } reset_rec_t;

  // A hit waiting in a front end for its turn on the bus. A live hit takes
  // its time from time_bus in its offer cycle.
  typedef struct {
    longint offer;
    longint seq;
    int     index;
    logic   epoch_idx;
    ts_t    t;
    int     tot;
    fine_t  fine;
    bit     live;
  } fe_hit_t;

  // A word recovered by the receiver, with the strobe that took its last bit,
  // the lane count it was striped over and whether a lane-count change came
  // right before it. The framer took the word by take_last, and take_first
  // is the earliest take that mel_lane_rx's unpack derives, with its limit
  // given there (-1 when the stream is too short to tell).
  typedef struct {
    word_t  word;
    longint strobe_tick;
    int     lanes;
    bit     after_change;
    longint take_first;
    longint take_last;
  } rx_word_t;

  // A register read on the line, in command order
  typedef struct {
    longint tick;
    int     addr;
    int     mon_sel;
  } reg_read_t;

  // A write of SVC_INTERVAL on the line, at the last bit of its last frame
  typedef struct {
    longint tick;
    int     interval;
  } svc_write_t;

  // A service frame as received: the cycles its head and last words left
  // the receiver (-1 until then) and the counters it carried
  typedef struct {
    longint head;
    longint last;
    int     group;
    longint values[32];
  } svc_frame_t;

  // A register read on the line with the MASK_ADDR in force for it, at the
  // tick of its frame and the cycle in which it reaches the configuration unit
  typedef struct {
    longint tick;
    longint n;
    int     addr;
    int     mask_addr;
  } line_read_t;

  // A pixel hit as accepted at its column bus, with its age a - T
  typedef struct {
    logic  epoch_idx;
    ts_t   t;
    fine_t fine;
    int    tot;
    int    age;
  } accepted_hit_t;

  // A mask-bus access on the line that a fine-time cover point samples
  typedef struct {
    longint n;
    int     mask_addr;
    bit     write;
  } mask_access_t;

  // An epoch switch command on the line, at the cycle it is decoded
  typedef struct {
    longint n;
    ts_t    at;
  } switch_cmd_t;

  // A write of HOT_LIMIT or HOT_INTERVAL on the line
  typedef struct {
    longint n;
    int     addr;
    int     data;
  } hot_write_t;

  // Interval run of the hot-pixel rate rule from a restart cycle on
  typedef struct {
    longint start;
    int     limit;
    longint period;
  } hot_restart_t;

  // A pixel that the stimulus drives hot, and the interval after the last
  // restart in which its counted hits must pass the limit
  typedef struct {
    int dc;
    int addr;
    int interval;
  } hot_pixel_t;

  // A configuration upset deposited by the testbench
  typedef struct {
    longint tick;
    int     copy;
    int     position;
  } upset_t;

  function automatic bit frame_crc_ok(logic [FRAME_W-1:0] frame);
    return crc4(frame[FRAME_W-1:CRC_W]) == frame[CRC_W-1:0];
  endfunction

  `include "mel_lane_rx.svh"

endpackage
