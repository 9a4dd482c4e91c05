/* Melodica-ROC reference model and stream checker, DPI-C interface */
#ifndef MEL_MODEL_H
#define MEL_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * SystemVerilog types map as for DPI-C: int is int, longint is long long,
 * output longint is long long *, string is const char *. Every tick is the
 * 64-bit cycle count after reset release and never wraps.
 */

/* Reference model */
void mel_model_reset(int num_dc, int num_sg);
void mel_model_cmd_bit(long long tick, int bit);
void mel_model_hit(long long tick, int src, int addr_or_strip, int epoch_idx, int t, int tot,
                   int fine);
void mel_model_prompt(long long tick, int group, int bits);
void mel_model_advance(long long tick);
int mel_model_next_word(long long *word);
void mel_model_finish(void);

/*
 * Monitor counter as the model counts it now: index 4 * source + counter for
 * the per-source counters (source numbers as in hit words), 288 + index for
 * the 18 global counters
 */
long long mel_model_counter(int index);
long long mel_model_counter_ahead(int index);

/* Expected time_bus of a tick, and the export cursor is separate from the checker's */
int mel_model_time_bus(long long tick);

/*
 * time_bus as the testbench saw it in a tick, handed over before
 * mel_model_advance of that tick, and the value the model expects there.
 * A switch or timestamp reset that may have met the old bank released or
 * not is decided by the epoch index in the tick its epoch would start.
 * mel_model_time_bus gives such a request as refused, and
 * mel_model_time_bus_if_accepted gives the value if it is accepted, or -1
 * when no such request is decided in that tick.
 */
int mel_model_time_bus_seen(long long tick, int bus);
int mel_model_time_bus_if_accepted(long long tick);

/* Stream checker */
void mel_check_config(int exact);

/*
 * Slots against service frames: mel_check_placements after every
 * mel_model_advance records when each slot was placed, and
 * mel_check_next_wait gives the tick from which the next slot still to
 * arrive waits, or -1 when the model has placed none
 */
void mel_check_placements(void);
long long mel_check_next_wait(void);
int mel_check_word(long long word);
int mel_check_end(void);
const char *mel_check_message(void);
int mel_check_stat(int which);

/*
 * Monitor counters reported by service frames, summed since reset and
 * numbered as for mel_model_counter. The testbench hands over every sum and
 * then checks them all: during the run no sum may pass the model's count,
 * and at the end each one must lie between the model's count at the
 * snapshot and its count now.
 */
void mel_check_counter_sum(int index, long long sum);
void mel_check_counter_snapshot(void);
int mel_check_counters(int final_check);

/*
 * Upper bound on the sums of the next service frame: the model's counts now,
 * and the check of the sums against them once the frame has arrived
 */
void mel_check_counter_bound(void);
int mel_check_counter_bound_sums(long long built_by);

/*
 * Counters for mel_check_stat. A latency sample runs from the tick of the
 * last bit of a VALIDATE frame to the last tick given to mel_model_advance
 * when its trailer reaches mel_check_word, in cycles. Wrong-epoch hits are
 * received hits outside their epoch's window or not expected in the event,
 * plus expected hits missing without a loss count. Lost validations are
 * VALIDATE tags that never arrived, neither as an event nor inside a run.
 * REJECT outcomes count those that the stream settled, open ones were left
 * taken or late by a slot that two or more REJECTs reached, and before ready
 * counts the REJECTs applied before their slot could start.
 */
enum mel_stat {
  MEL_STAT_WORDS = 0,
  MEL_STAT_EVENTS = 1,
  MEL_STAT_HITS = 2,
  MEL_STAT_EXPECTED_HITS = 3,
  MEL_STAT_MISSING_HITS = 4,
  MEL_STAT_OVERFLOW = 5,
  MEL_STAT_TRUNCATED = 6,
  MEL_STAT_RUNS = 7,
  MEL_STAT_REG_READS = 8,
  MEL_STAT_SVC_FRAMES = 9,
  MEL_STAT_ERRORS = 10,
  MEL_STAT_LATENCY_P50 = 11,
  MEL_STAT_LATENCY_P99 = 12,
  MEL_STAT_LATENCY_MAX = 13,
  MEL_STAT_LATENCY_SAMPLES = 14,
  MEL_STAT_WRONG_EPOCH = 15,
  MEL_STAT_LOST_VALIDATIONS = 16,
  MEL_STAT_REJECTS_TAKEN = 17,
  MEL_STAT_REJECTS_LATE = 18,
  MEL_STAT_REJECTS_UNMATCHED = 19,
  MEL_STAT_REJECTS_OPEN = 20,
  MEL_STAT_REJECTS_BEFORE_READY = 21,
  MEL_STAT_COUNT = 22
};

#ifdef __cplusplus
}
#endif

#endif
