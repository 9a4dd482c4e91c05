/* Melodica-ROC reference model, state shared by the model and the checker */
#ifndef MEL_MODEL_INT_H
#define MEL_MODEL_INT_H

#include <stddef.h>
#include <stdint.h>

#include "mel_model.h"

#define MEL_NUM_DC_MAX 64
#define MEL_NUM_SG_MAX 8
#define MEL_NUM_SRC 72
#define MEL_DC_DEPTH 32
#define MEL_SG_DEPTH 64
#define MEL_CLUSTER_TABLE 8
#define MEL_M_IN 16
#define MEL_CLUSTER_CLOSE 4
#define MEL_HIT_CAP 255
#define MEL_NUM_SLOTS 16
#define MEL_GAP_REPLIES 16
#define MEL_NUM_GLOBAL 18
#define MEL_HOT_SETS 16
#define MEL_HOT_DISCARDS 17
#define MEL_OFF_MARGIN 8
#define MEL_REGIONS 16

enum { MODE_VALIDATED = 0, MODE_TRIGGERLESS = 1, MODE_SELF = 2, MODE_OFF = 3 };
enum { KIND_VALIDATE = 0, KIND_SELF = 1, KIND_SLICE = 2 };
enum { RUN_FULL = 1, RUN_LOST = 2, RUN_NO_EPOCH = 4 };
enum { ITEM_EVENT, ITEM_RUN, ITEM_REG };

/* Outcomes of a REJECT, as a set of the ones the ports still allow */
enum { REJECT_TAKEN = 1, REJECT_LATE = 2, REJECT_UNMATCHED = 4 };

/* How the checker received a slot */
enum { SHOWN_NONE, SHOWN_EVENT, SHOWN_REJECTED, SHOWN_REFUSED };

typedef struct {
  int latency;
  int window;
  int mode;
  int lanes_m1;
  int dfe;
  int slice_len;
  int self_delay;
  int self_holdoff;
  int fine_en;
} mel_bank;

/* One epoch from its first tick to its release */
typedef struct {
  int num;
  int idx;
  int64_t base;
  int64_t first_tick;
  int64_t end_tick;
  int64_t release_tick;
  int64_t release_earliest;
  int live;
  mel_bank cfg;
  uint16_t mask[MEL_NUM_SRC][16];
  int8_t offset[MEL_NUM_DC_MAX][MEL_REGIONS];
  int64_t next_slice;
} mel_epoch;

/* Window of one epoch claimed by a validation, on the tick count */
typedef struct {
  int epoch;
  int64_t start;
  int width;
} mel_claim;

typedef struct {
  int src;
  uint64_t word;
} mel_hit_word;

typedef struct {
  int type;
  int kind;
  int vsrc;
  int epoch_num;
  int evt_num;
  int v_ts;
  int lanes_m1;
  int64_t v_abs;
  int64_t line_tick;
  int64_t ready_tick;
  int num_claims;
  mel_claim claim[2];
  int final;

  int num_hits;
  int hit_cap;
  mel_hit_word *hits;
  int num_maybe;
  int maybe_cap;
  uint64_t *maybe;
  int overflow_lo[MEL_NUM_SRC];
  int overflow_hi[MEL_NUM_SRC];

  int may_refuse;
  int own_slot;
  int joined;
  int received;

  int run_flags;
  int run_first;
  int run_count;

  uint64_t reg_word;
  int num_replies;
  int64_t reply_from[MEL_GAP_REPLIES];
  uint64_t reply_word[MEL_GAP_REPLIES];
  int64_t gap_placed;
  int64_t read_tick;
  int64_t received_tick;
  int dropped;
  int reply_span;

  int64_t placed_tick;
  int64_t hold_end;
  int64_t reject_ready;
  int reject_first;
  int reject_last;
  int shown;
  int sent_rejected;
  int64_t start_tick;
  int *skip_hits;
  int skipped;
} mel_item;

/*
 * One REJECT applied in tick apply. item is the slot that the tag record
 * names, or -1 for NONE, and allowed is the set of outcomes still open.
 * before_ready is set when the REJECT came before the slot could start, and
 * two_slots when an older slot that has not left holds the same tag.
 */
typedef struct {
  int64_t apply;
  int tag;
  int item;
  int allowed;
  int before_ready;
  int two_slots;
  int next;
} mel_reject;

/* Expected stream, kept for the checker */
typedef struct {
  mel_item *items;
  int num_items;
  int cap_items;
  mel_epoch *epochs;
  int num_epochs;
  int64_t now;
  long long global_count[MEL_NUM_GLOBAL];
  int undecided_unseen;
  int gap_bound_unseen;
  mel_reject *rejects;
  int num_rejects;
  int cap_rejects;
  long long skip_slack[MEL_NUM_SRC];
  long long open_truncated[MEL_NUM_SRC];
} mel_expect;

extern mel_expect mel_exp;

int mel_model_item_words(const mel_item *item, uint64_t *words, int max_words);

/* Whether two items claim a common tick of one epoch */
int mel_model_claims_overlap(const mel_item *a, const mel_item *b);
int mel_model_holds_hit(const mel_item *it, const mel_hit_word *hit);

/* Room for need elements, doubling the capacity */
void *mel_model_grow(void *ptr, int *cap, int need, size_t size);
void mel_check_on_reset(void);
const mel_epoch *mel_model_epoch_by_num(int num);
int mel_check_last_event_item(void);

/* In loss-covered mode the block may refuse as full any validation that the model placed */
int mel_check_loss_covered(void);

/*
 * The release inside the gap as the ports show it: the release tick lies in
 * [lo, hi], and the checker narrows it from a reply, an event or a run
 */
void mel_model_gap_narrow(int64_t lo, int64_t hi);

/* Latest tick at which the block can find the slot complete, as far as the release tick is known */
int64_t mel_model_ready_latest(const mel_item *item);
long long mel_model_counter_behind(int index);

/*
 * The checker tells the model how a VALIDATE slot arrived, which settles the
 * REJECTs of that slot. It returns 0, or 1 with the reason in why when no
 * outcome fits what arrived.
 */
int mel_model_reject_shown(int index, int shown, char *why, size_t size);

/* Tick of the REJECT that took the slot before it could start, or -1 */
int64_t mel_model_reject_before_ready(const mel_item *item);

/* Outcome counts in the REJECTs applied so far: exactly one outcome, or still open and allowing it */
long long mel_model_reject_count(int outcome, int open);

/*
 * The self-test plays the block with the model's own stream. It starts a
 * slot start_delay ticks after the slot is ready and delivers words lag
 * ticks after it starts them, and it takes a REJECT when the slot has not
 * started and the checker cannot see that it started.
 */
void mel_model_stand_in(int start_delay, int lag);

/*
 * Outcome of a switch or timestamp reset near a release that the model has
 * already fixed, for the tick its epoch would start: 1 accepted, 0 refused,
 * -1 when none is fixed
 */
int mel_model_switch_outcome(long long tick);

/* Source number at a position of the build's source order (double columns first), or -1 */
int mel_model_source_at(int position);

/*
 * Hot pixels. mel_model_hot_word gives the 16 hot bits of a mask word as
 * they stand after the last tick stepped, and mel_model_hot_since the
 * acceptance tick of the hit that made the pixel hot, or -1.
 * mel_model_hot_covers is 1 when every hit of the pixel accepted from tick
 * first to tick last must be a hot discard.
 */
int mel_model_hot_word(int src, int word);
int64_t mel_model_hot_since(int src, int addr);
int mel_model_hot_covers(int src, int addr, int64_t first, int64_t last);

/*
 * Hot-pixel cases met since the last reset. Bit 0: a pixel became hot.
 * Bit 1: a hot discard, bit 2: one of a hit whose epoch index was not the
 * current index. Bit 3: a clear met a pixel that a hit accepted in the
 * clear's n or n + 1 had made hot, so it stayed hot. Bit 4: a counted hit
 * accepted one or two ticks before a boundary or restart, bit 5: one
 * accepted in the boundary or restart tick itself.
 */
int mel_model_hot_cases(void);

/* Ticks by which the offsets of an epoch can move a corrected time, 0 with FINE_EN clear */
int mel_model_margin(const mel_epoch *e);

/* Tick at which a pixel hit word of an event was stamped, with the D_fe of its epoch, or -1 */
int64_t mel_check_hit_stamp(uint64_t head, uint64_t hit, int64_t v_abs, int *dfe);

/* Loads the sums of the service frames that the checker received as the reported counter sums */
void mel_check_frame_counters(void);

#endif
