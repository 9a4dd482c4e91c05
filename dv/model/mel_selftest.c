/* Runs a stimulus file through the model alone and checks its own output stream */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mel_crc.h"
#include "mel_model_int.h"

#define IDLE_FRAME 0x0BC9
#define SYNC_FRAME 0x173D

typedef struct {
  long tick;
  int kind;
  int a;
  int b;
  int c;
  int d;
  int fine;
  long seq;
} record_t;

typedef struct {
  long offer;
  long seq;
  int src;
  int addr;
  int epoch_idx;
  int t;
  int tot;
  int fine;
} offer_t;

static int by_tick(const void *x, const void *y) {
  const record_t *a = x;
  const record_t *b = y;
  if (a->tick != b->tick) return a->tick < b->tick ? -1 : 1;
  return a->seq < b->seq ? -1 : a->seq > b->seq;
}

static int by_offer(const void *x, const void *y) {
  const offer_t *a = x;
  const offer_t *b = y;
  if (a->offer != b->offer) return a->offer < b->offer ? -1 : 1;
  return a->seq < b->seq ? -1 : a->seq > b->seq;
}

static int verbose;

/*
 * A corruption changes one word of the model's stream, and the checker must
 * fail on it with the given message. A changed hit is changed in the model's
 * event as well, so only the invariants can catch it, as they must when the
 * model shares a fault with the block.
 */
typedef struct {
  const char *name;
  const char *message;
} corruption_t;

static const corruption_t corruptions[] = {
    {"mode_header", "outside its window"},
    {"mode_before", "outside its window"},
    {"extra_reason", "but its numbers were refused for"},
    {"later_index", "outside its window"},
    {"reject_hit", "after the rejected run word of tag"},
    {"reject_tag", "rejected run word of tag 2 received, kind 0 number 1 expected"},
    {"reject_count", "rejected run word of tag 1 with count 2"},
    {"reject_missing", "so its rejected run word must stand in its place"},
    {"reject_event", "arrived as an event, but the REJECT applied at tick"},
    {"reject_counter", "global counter 14 reported"},
    {"reject_expired", "hits that only rejected slots claimed"},
    {"reject_early", "had started before every REJECT of it"},
    {"hot_read", "register read"},
    {"hot_hit", "of a hot pixel"},
    {"hot_sets", "global counter 16 reported"},
    {"hot_discards", "global counter 17 reported"},
    {"global_short", "service frame group 15 with 9 data words"},
    {"gap_twice", "global counters 3, 4, 5 and 17 report"},
    {"fine_code", "misses 1 hits, loss word covers 0"},
    {"fine_edge", "outside its window"},
    {"fine_slice", "outside its window"},
};

static const corruption_t *corruption;
static int corrupted;
static int first_error_after;
static char first_error[640];
static uint64_t open_head;

static uint64_t set_field(uint64_t w, int hi, int lo, uint64_t value) {
  uint64_t mask = ((1ULL << (hi - lo + 1)) - 1) << lo;
  return (w & ~mask) | ((value << lo) & mask);
}

static int get_field(uint64_t w, int hi, int lo) { return (int)((w >> lo) & ((1ULL << (hi - lo + 1)) - 1)); }

/* Event of the open header that the checker has not received yet */
static mel_item *open_event(void) {
  for (int i = 0; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type == ITEM_EVENT && !it->received && it->kind == get_field(open_head, 43, 42) &&
        it->evt_num == get_field(open_head, 31, 16))
      return it;
  }
  return NULL;
}

/*
 * A pixel of an epoch that the VALIDATE does not claim, on the late edge of
 * that epoch's own window: the header's epoch, or the one before it
 */
static uint64_t unclaimed_pixel(uint64_t w) {
  const mel_epoch *he = mel_model_epoch_by_num(get_field(open_head, 39, 32));
  if (!he || get_field(open_head, 43, 42) != KIND_VALIDATE) return w;
  const mel_epoch *target = he;
  if (!strcmp(corruption->name, "mode_before")) target = he > mel_exp.epochs ? he - 1 : NULL;
  if (!target || target->cfg.mode == MODE_VALIDATED || target->idx == get_field(w, 28, 28)) return w;
  int v = get_field(open_head, 15, 0);
  int t = (int)((v + he->base - target->base - target->cfg.latency) & 0xFFFF);
  return set_field(set_field(w, 28, 28, (uint64_t)target->idx), 15, 0, (uint64_t)t);
}

/*
 * A self-validation pixel moved to the released index, on the late edge of
 * the old epoch's window when that window lies after the old epoch's last
 * tick. Only a later epoch that took the index can have stamped it there.
 */
static uint64_t later_index_pixel(uint64_t w, const mel_item *it) {
  const mel_epoch *he = mel_model_epoch_by_num(get_field(open_head, 39, 32));
  if (!it || !he || he == mel_exp.epochs || get_field(open_head, 43, 42) != KIND_SELF) return w;
  const mel_epoch *before = he - 1;
  if (before->cfg.mode != MODE_SELF || get_field(w, 28, 28) != he->idx) return w;
  if (it->v_abs - before->cfg.latency < before->end_tick) return w;
  int v = get_field(open_head, 15, 0);
  int t = (int)((v + he->base - before->base - before->cfg.latency) & 0xFFFF);
  return set_field(set_field(w, 28, 28, (uint64_t)before->idx), 15, 0, (uint64_t)t);
}

/* Hot-bank reads are the only MASK_DATA reads of the hot scenarios, so the first reply is one */
static uint64_t hot_read_reply(uint64_t w) {
  if (get_field(w, 47, 44) != 0xA || get_field(w, 39, 32) != 0x09 || !get_field(w, 15, 0)) return w;
  corrupted = 1;
  return w ^ (1ULL << __builtin_ctzll(w & 0xFFFF));
}

/*
 * A pixel hit moved onto a pixel of its double column that was hot for
 * every tick in which the hit could have been accepted, in the model's
 * event too, so that only the hot-pixel invariant can catch it
 */
static uint64_t hot_pixel_word(uint64_t w, mel_item *it) {
  int dfe = 0;
  int64_t stamped = mel_check_hit_stamp(open_head, w, it->v_abs, &dfe);
  if (stamped < 0) return w;
  for (int addr = 0; addr < 256; addr++) {
    if (!mel_model_hot_covers(get_field(w, 43, 37), addr, stamped, stamped + dfe)) continue;
    uint64_t changed = set_field(w, 36, 29, (uint64_t)addr);
    int taken = 0;
    for (int i = 0; i < it->num_hits; i++) taken |= (it->hits[i].word & ~(0xFFULL << 16)) == (changed & ~(0xFFULL << 16));
    if (!taken) return changed;
  }
  return w;
}

/*
 * Fine-time expectations of a scenario, written from the correction rule
 * in the scenario itself: pixel words that must arrive in the event with a
 * given kind, epoch number and V (with once set, in no other event), words
 * that must arrive in no event, the register replies in order, and the
 * refused-access count
 */
typedef struct {
  int kind;
  int epoch_num;
  int v;
  int once;
  uint64_t word;
} fine_hit_t;

#define FINE_HITS 32
#define FINE_REPLIES 32
#define FINE_RECEIVED 4096

static struct {
  int active;
  fine_hit_t hits[FINE_HITS];
  int num_hits;
  uint64_t absent[8];
  int num_absent;
  uint64_t replies[FINE_REPLIES];
  int num_replies;
  long long refused;
  struct {
    int epoch_num;
    int v;
    long placed;
  } slices[8];
  int num_slices;
  struct {
    int tag;
    long ready;
  } slots[4];
  int num_slots;
  int release_epoch;
  long release_tick;
} fine_expect;

/* Pixel words and register replies as the checker received them, with the header of each pixel word */
static struct {
  uint64_t head;
  uint64_t word;
} fine_received[FINE_RECEIVED];
static int num_fine_received;
static uint64_t fine_replies[FINE_REPLIES];
static int num_fine_replies;
static uint64_t received_head;

static uint64_t pixel_word(int dc, int addr, int idx, int fine, int tot, int t) {
  return (0x2ULL << 44) | ((uint64_t)dc << 37) | ((uint64_t)addr << 29) | ((uint64_t)idx << 28) |
         ((uint64_t)fine << 24) | ((uint64_t)tot << 16) | (uint64_t)t;
}

static uint64_t reply_word(int addr, int invalid, int data) {
  return (0xAULL << 44) | ((uint64_t)addr << 32) | ((uint64_t)invalid << 16) | (uint64_t)data;
}

static void expect_hit(int kind, int epoch_num, int v, int once, uint64_t word) {
  fine_expect.hits[fine_expect.num_hits++] = (fine_hit_t){kind, epoch_num, v, once, word};
}

static void expect_reply(int addr, int invalid, int data) {
  fine_expect.replies[fine_expect.num_replies++] = reply_word(addr, invalid, data);
}

static void fine_receive(uint64_t w) {
  int type = get_field(w, 47, 44);
  if (type == 1) received_head = w;
  if (type == 2 && num_fine_received < FINE_RECEIVED) {
    fine_received[num_fine_received].head = received_head;
    fine_received[num_fine_received++].word = w;
  }
  if (type == 0xA && num_fine_replies < FINE_REPLIES) fine_replies[num_fine_replies++] = w;
}

static int open_head_is(int kind, int epoch_num, int v) {
  return get_field(open_head, 43, 42) == kind && get_field(open_head, 39, 32) == epoch_num &&
         get_field(open_head, 15, 0) == v;
}

/*
 * A fine code changed in the stream only, a window-edge hit swapped for the
 * one that its offset moves out of the window, and the overlap's old-epoch
 * hit in place of a new-epoch one in the new epoch's first slice
 */
static uint64_t fine_pixel_word(uint64_t w, int *model_too) {
  const char *name = corruption->name;
  *model_too = 1;
  if (!strcmp(name, "fine_code") && open_head_is(KIND_VALIDATE, 1, 5209)) {
    *model_too = 0;
    return w ^ (0x5ULL << 24);
  }
  if (!strcmp(name, "fine_edge") && open_head_is(KIND_VALIDATE, 1, 5209) && w == pixel_word(1, 3, 1, 1, 2, 782))
    return pixel_word(1, 4, 1, 1, 2, 778);
  if (!strcmp(name, "fine_slice") && open_head_is(KIND_SLICE, 2, 9992) && w == pixel_word(0, 64, 0, 1, 2, 9992))
    return pixel_word(0, 0, 1, 0, 2, 10007);
  return w;
}

static uint64_t corrupt(uint64_t w) {
  int type = get_field(w, 47, 44);
  if (type == 1) open_head = w;
  if (corrupted || !corruption) return w;
  if (!strcmp(corruption->name, "hot_read")) return hot_read_reply(w);
  if (!strncmp(corruption->name, "fine_", 5)) {
    mel_item *it = type == 2 ? open_event() : NULL;
    int model_too = 0;
    uint64_t changed = it ? fine_pixel_word(w, &model_too) : w;
    if (changed == w) return w;
    for (int i = 0; model_too && i < it->num_hits; i++)
      if (it->hits[i].word == w) it->hits[i].word = changed;
    corrupted = 1;
    return changed;
  }
  if (!strcmp(corruption->name, "extra_reason")) {
    int flags = get_field(w, 41, 39);
    int extra = RUN_FULL;
    while (flags & extra) extra <<= 1;
    if (type != 6 || extra > RUN_NO_EPOCH) return w;
    corrupted = 1;
    return set_field(w, 41, 39, (uint64_t)(flags | extra));
  }
  if (type != 2) return w;
  mel_item *it = open_event();
  if (!it) return w;
  uint64_t changed = !strcmp(corruption->name, "later_index") ? later_index_pixel(w, it)
                     : !strcmp(corruption->name, "hot_hit")   ? hot_pixel_word(w, it)
                                                              : unclaimed_pixel(w);
  if (changed == w) return w;
  for (int i = 0; i < it->num_hits; i++)
    if (it->hits[i].word == w) {
      it->hits[i].word = changed;
      corrupted = 1;
      if (verbose) printf("hit %012llx changed to %012llx\n", (unsigned long long)w, (unsigned long long)changed);
      return changed;
    }
  return w;
}

/* Slot that the stand-in sent as a rejected run word with this tag */
static mel_item *rejected_item(int tag) {
  for (int i = 0; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type == ITEM_EVENT && it->sent_rejected && !it->received && it->evt_num == tag) return it;
  }
  return NULL;
}

/*
 * The reject corruptions change the rejected run word of tag 1, or add a
 * hit of the slot after the first rejected run word of a slot with hits
 */
static int corrupt_words(uint64_t w, uint64_t *out) {
  static int dropping;
  if (dropping) {
    dropping = get_field(w, 47, 44) != 5;
    return 0;
  }

  /* The event of tag 3 replaced by its rejected run word */
  if (!corrupted && corruption && !strcmp(corruption->name, "reject_early") && get_field(w, 47, 44) == 1 &&
      get_field(w, 43, 42) == KIND_VALIDATE && get_field(w, 31, 16) == 3) {
    out[0] = (0x6ULL << 44) | (1ULL << 38) | (3ULL << 16) | 1;
    corrupted = 1;
    dropping = 1;
    return 1;
  }
  int reject = !corrupted && corruption && !strncmp(corruption->name, "reject_", 7);
  if (!reject || get_field(w, 47, 44) != 6 || !get_field(w, 38, 38)) {
    out[0] = corrupt(w);
    return 1;
  }
  int tag = get_field(w, 31, 16);
  mel_item *it = rejected_item(tag);
  out[0] = w;
  if (!strcmp(corruption->name, "reject_hit")) {
    if (!it || !it->num_hits) return 1;
    out[1] = it->hits[0].word;
    corrupted = 1;
    return 2;
  }
  if (tag != 1) return 1;
  if (!strcmp(corruption->name, "reject_tag")) {
    out[0] = set_field(w, 31, 16, 2);
    corrupted = 1;
  }
  if (!strcmp(corruption->name, "reject_count")) {
    out[0] = set_field(w, 15, 0, 2);
    corrupted = 1;
  }
  if (!strcmp(corruption->name, "reject_missing")) {
    corrupted = 1;
    return 0;
  }
  if (!strcmp(corruption->name, "reject_event") && it) {
    uint64_t words[600];
    int n = mel_model_item_words(it, words, 600);
    for (int i = 0; i < n && i < 8; i++) out[i] = words[i];
    corrupted = 1;
    return n < 8 ? n : 8;
  }
  return 1;
}

/* Words wait lag ticks before the checker sees them, as behind a slow lane */
static long lag;
static long long *queue_word;
static long *queue_tick;
static long queue_head;
static long queue_num;
static long queue_cap;

static void check_word(long tick, long long word) {
  if (verbose) printf("%ld %012llx\n", tick, word);
  fine_receive((uint64_t)word);
  if (!mel_check_word(word)) return;
  if (!first_error[0]) {
    snprintf(first_error, sizeof(first_error), "%s", mel_check_message());
    first_error_after = corrupted;
  }
  if (!corruption) fprintf(stderr, "selftest: %s\n", mel_check_message());
}

static void deliver(long tick, int all) {
  while (queue_head < queue_num && (all || queue_tick[queue_head] + lag <= tick)) {
    long long word = queue_word[queue_head++];
    check_word(tick, word);
  }
}

static void drain_words(long tick) {
  long long word;
  while (mel_model_next_word(&word)) {
    uint64_t out[8];
    int n = corrupt_words((uint64_t)word, out);
    for (int i = 0; i < n; i++) {
      if (queue_num == queue_cap) {
        queue_cap = queue_cap ? 2 * queue_cap : 4096;
        queue_word = realloc(queue_word, sizeof(long long) * (size_t)queue_cap);
        queue_tick = realloc(queue_tick, sizeof(long) * (size_t)queue_cap);
        if (!queue_word || !queue_tick) abort();
      }
      queue_word[queue_num] = (long long)out[i];
      queue_tick[queue_num++] = tick;
    }
  }
  deliver(tick, 0);
}

/*
 * Counters as the stand-in reports them. It takes a REJECT that came before
 * it started the slot, unless the checker would see the start first, and
 * every later one of that slot is late.
 */
static long long stand_in_outcome(int outcome) {
  long long count = 0;
  for (int i = 0; i < mel_exp.num_rejects; i++) {
    const mel_reject *r = &mel_exp.rejects[i];
    int result = REJECT_UNMATCHED;
    if (r->item >= 0) {
      const mel_item *it = &mel_exp.items[r->item];
      int taken = it->sent_rejected && r->apply <= it->start_tick && (r->allowed & REJECT_TAKEN) &&
                  (r->before_ready || r->apply + 3 <= it->start_tick + lag);
      result = taken ? REJECT_TAKEN : REJECT_LATE;
    }
    count += result == outcome;
  }
  return count;
}

/*
 * With --released-hits the stand-in reports the old-epoch hits that a
 * release gap leaves open as no-epoch discards, as a block that released
 * before them does
 */
static int released_hits;

/*
 * One global service frame at the end carries every global counter, 24
 * bits each from stream bit 0 on, 44 stream bits to a data word
 */
static void send_global_frame(long tick) {
  int base = 4 * MEL_NUM_SRC;
  long long value[MEL_NUM_GLOBAL];
  for (int k = 0; k < MEL_NUM_GLOBAL; k++) value[k] = mel_model_counter(base + k);
  value[13] = stand_in_outcome(REJECT_TAKEN);
  value[14] = stand_in_outcome(REJECT_LATE);
  value[15] = stand_in_outcome(REJECT_UNMATCHED);
  static const int held[3] = {3, 4, MEL_HOT_DISCARDS};
  for (int i = 0; released_hits && i < 3; i++) {
    long long open = mel_model_counter_behind(base + held[i]);
    value[held[i]] -= open;
    value[5] += open;
  }
  int words = (24 * MEL_NUM_GLOBAL + 43) / 44;
  const char *name = corruption ? corruption->name : "";
  if (!corrupted && !strcmp(name, "hot_sets") && value[MEL_HOT_SETS]) value[MEL_HOT_SETS]++, corrupted = 1;
  if (!corrupted && !strcmp(name, "hot_discards") && value[MEL_HOT_DISCARDS]) value[MEL_HOT_DISCARDS]++, corrupted = 1;
  if (!corrupted && !strcmp(name, "gap_twice") && mel_model_counter_behind(base + MEL_HOT_DISCARDS))
    value[5]++, corrupted = 1;
  uint64_t data[32] = {0};
  for (int k = 0; k < MEL_NUM_GLOBAL; k++)
    for (int bit = 0; bit < 24; bit++) {
      int at = 24 * k + bit;
      data[at / 44] |= (uint64_t)((value[k] >> bit) & 1) << (at % 44);
    }
  if (!corrupted && !strcmp(name, "global_short")) {
    words--;
    corrupted = 1;
  }
  check_word(tick, (long long)((0x8ULL << 44) | (15ULL << 40) | ((uint64_t)words << 32)));
  for (int i = 0; i < words; i++) check_word(tick, (long long)((0x9ULL << 44) | data[i]));
}

/*
 * The stand-in skips every slot that it took after the slot was complete,
 * so the hits that only such slots claimed count as expired
 */
static int report_counters(void) {
  int base = 4 * MEL_NUM_SRC;
  mel_check_counter_snapshot();
  for (int i = 0; i < base; i++) mel_check_counter_sum(i, mel_model_counter(i));
  for (int src = 0; src < MEL_NUM_SRC; src++) {
    long long expired = mel_model_counter(4 * src + 2) + mel_exp.skip_slack[src];
    if (corruption && !corrupted && !strcmp(corruption->name, "reject_expired") && mel_exp.skip_slack[src]) {
      expired++;
      corrupted = 1;
    }
    mel_check_counter_sum(4 * src + 2, expired);
  }
  mel_check_frame_counters();
  if (corruption && !strcmp(corruption->name, "reject_counter") && stand_in_outcome(REJECT_TAKEN) > 0) {
    mel_check_counter_sum(base + 13, stand_in_outcome(REJECT_TAKEN) - 1);
    mel_check_counter_sum(base + 14, stand_in_outcome(REJECT_LATE) + 1);
    corrupted = 1;
  }
  if (!mel_check_counters(1)) return 0;
  if (!first_error[0]) {
    snprintf(first_error, sizeof(first_error), "%s", mel_check_message());
    first_error_after = corrupted;
  }
  if (!corruption) fprintf(stderr, "selftest: %s\n", mel_check_message());
  return 1;
}

/* Result of a corruption run */
static int corruption_result(const char *stim) {
  const char *verdict = "PASS";
  const char *reason = "the checker failed the changed word";
  if (!corrupted) {
    verdict = "FAIL";
    reason = "no word to change";
  } else if (!first_error[0]) {
    verdict = "FAIL";
    reason = "the checker passed the changed stream";
  } else if (!first_error_after) {
    verdict = "FAIL";
    reason = "the checker failed before the change";
  } else if (!strstr(first_error, corruption->message)) {
    verdict = "FAIL";
    reason = "the checker failed for another reason";
  }
  printf("%s checker %s %s: %s%s%s\n", verdict, corruption->name, stim, reason, first_error[0] ? ": " : "",
         first_error);
  return strcmp(verdict, "PASS") != 0;
}

/* Stimulus records, from a file or from a built-in scenario */
static record_t *recs;
static long num_recs;
static long cap_recs;

static void add_record(long tick, int kind, int a, int b, int c, int d) {
  if (num_recs == cap_recs) {
    cap_recs = cap_recs ? cap_recs * 2 : 4096;
    recs = realloc(recs, sizeof(record_t) * (size_t)cap_recs);
    if (!recs) abort();
  }
  record_t *r = &recs[num_recs];
  r->tick = tick;
  r->kind = kind;
  r->a = a;
  r->b = b;
  r->c = c;
  r->d = d;
  r->fine = 0;
  r->seq = num_recs++;
}

static int read_stimulus(const char *path, long *end, long *drain, int *exact) {
  FILE *in = fopen(path, "r");
  if (!in) {
    perror(path);
    return 1;
  }
  char line[256];
  while (fgets(line, sizeof(line), in)) {
    record_t r;
    memset(&r, 0, sizeof(r));
    char key[32];
    char value[32];
    if (line[0] == '#' || line[0] == '\n') continue;
    if (sscanf(line, "CFG %31s %31s", key, value) == 2) {
      if (!strcmp(key, "drain")) *drain = atol(value);
      if (!strcmp(key, "exact")) *exact = atoi(value);
      continue;
    }
    if (sscanf(line, "END %ld", end) == 1) continue;
    if (line[0] == 'P' || line[0] == 'S') {
      if (sscanf(line + 1, "%ld %d %d %d %d %d", &r.tick, &r.a, &r.b, &r.c, &r.d, &r.fine) < 4) continue;
      r.kind = line[0];
    } else if (line[0] == 'F') {
      if (sscanf(line + 1, "%ld %x", &r.tick, (unsigned *)&r.a) != 2) continue;
      r.kind = 'F';
    } else if (line[0] == 'B') {
      if (sscanf(line + 1, "%ld %d", &r.tick, &r.a) != 2) continue;
      r.kind = 'B';
    } else if (line[0] == 'R') {
      if (sscanf(line + 1, "%ld %d", &r.tick, &r.a) != 2 || r.a < 1) continue;
      r.kind = 'R';
    } else {
      continue;
    }
    add_record(r.tick, r.kind, r.a, r.b, r.c, r.d);
    if (r.kind == 'P') recs[num_recs - 1].fine = r.fine & 0xF;
  }
  fclose(in);
  return 0;
}

/* Command frames on the 16-tick grid from tick 0 */
enum { OP_SWITCH = 3, OP_WRITE = 4, OP_READ = 5, OP_REJECT = 6, OP_DATA = 7 };
enum {
  REG_STATUS = 0x01,
  REG_COMP_FOCAL = 0x03,
  REG_L2_HOLD = 0x06,
  REG_HOT_LIMIT = 0x07,
  REG_MASK_ADDR = 0x08,
  REG_MASK_DATA = 0x09,
  REG_MON_SEL = 0x0A,
  REG_MON_DATA_LO = 0x0B,
  REG_HOT_INTERVAL = 0x0D,
  REG_LATENCY = 0x10,
  REG_WINDOW = 0x11,
  REG_MODE = 0x12,
  REG_DFE = 0x14,
  REG_SLICE_LEN = 0x15,
  REG_FINE_EN = 0x20,
  REG_ACT_FINE_EN = 0x28
};
enum { OP_TS_RESET = 2 };
#define MASK_ADDR_HOT 0x40
#define MASK_ADDR_OFFSET 0x20
#define MASK_ADDR_BANK1 0x80

static int frame_of(int upper) { return (upper << 4) | crc4(upper); }

static long send(long tick, int frame) {
  add_record(tick, 'F', frame, 0, 0, 0);
  return tick + 16;
}

static long opcode(long tick, int op, int payload) { return send(tick, frame_of((op << 8) | (payload & 0xFF))); }

static long epoch_switch(long tick, int x) {
  tick = opcode(tick, OP_SWITCH, 0);
  tick = opcode(tick, OP_DATA, x >> 8);
  return opcode(tick, OP_DATA, x & 0xFF);
}

static long write_reg(long tick, int addr, int data) {
  tick = opcode(tick, OP_WRITE, addr);
  tick = opcode(tick, OP_DATA, data >> 8);
  return opcode(tick, OP_DATA, data);
}

/*
 * A gamma VALIDATE with phase 0 at frame tick f has V = f, and at the reset
 * latency and window it claims f - 4,427 to f - 4,095. Three pixels of double
 * column dc lie inside that window.
 */
static long validate(long tick, int tag, int dc) {
  for (int i = 0; i < 3; i++) add_record(tick - 4300 + 30 * i, 'P', dc, 16 * tag + i, 4, 0);
  return send(tick, frame_of((1 << 11) | (tag & 63)));
}

static long sync_line(void) {
  long tick = 0;
  for (int i = 0; i < 24; i++) tick = send(tick, SYNC_FRAME);
  return tick;
}

/* Outcome counts that a scenario must end with, for the stand-in without and with a start delay */
typedef struct {
  int taken;
  int late;
  int unmatched;
  int open;
  int before_ready;
} outcomes_t;

/*
 * With L2_HOLD at 2,000 every slot below is ready 2,025 ticks after its
 * frame. Tag 1 is taken inside its hold and carries the lost run of tag 2.
 * Tag 3 is rejected 93 ticks after its hold end, which the stand-in takes
 * when it starts slots 500 ticks after they are ready. Tags 0 and 4 are
 * late, the REJECT of tag 4 breaks an open REG_WRITE, and tag 50 was never
 * sent.
 */
static long scenario_reject(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_L2_HOLD, 2000);
  opcode(tick, OP_READ, REG_L2_HOLD);

  validate(6000, 0, 0);
  validate(6400, 1, 1);
  send(6800, frame_of((1 << 11) | 2) ^ 1);
  validate(7200, 3, 3);
  validate(7600, 4, 4);
  validate(8000, 5, 5);

  opcode(7408, OP_REJECT, 1);
  opcode(9296, OP_REJECT, 3);
  opcode(9600, OP_REJECT, 0);
  opcode(9808, OP_REJECT, 50);
  opcode(10000, OP_REJECT, 0x40 | 5);
  opcode(10400, OP_WRITE, 0x04);
  opcode(10416, OP_REJECT, 4);

  tick = write_reg(10800, REG_MON_SEL, 0x200 | 13);
  opcode(tick, OP_READ, REG_MON_DATA_LO);
  *prompt = (outcomes_t){1, 3, 1, 0, 1};
  *delayed = (outcomes_t){2, 2, 1, 0, 1};
  return 11200;
}

/*
 * Three REJECTs of one slot, the first inside the hold. With a start delay
 * the stand-in takes the second too, which the stream cannot tell from late.
 */
static long scenario_reject_twice(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  write_reg(tick + 16, REG_L2_HOLD, 2000);
  validate(6000, 0, 0);
  validate(6400, 1, 1);
  opcode(6416, OP_REJECT, 0);
  opcode(6800, OP_REJECT, 0);
  opcode(9008, OP_REJECT, 0);
  *prompt = (outcomes_t){1, 2, 0, 0, 1};
  *delayed = (outcomes_t){1, 1, 0, 1, 1};
  return 9400;
}

/*
 * L2_HOLD at 4,095 keeps 16 slots (tags 0 to 15) for the whole busy run of
 * tags 16 to 63 and the second tag 0. The REJECTs of tag 0 and of tag 20
 * are unmatched while the slot of the first tag 0 still waits. Once that
 * slot has left, tag 5 comes again (tags 1 to 4 lost) and takes a slot while
 * the first tag 5 still waits, and its REJECT takes the younger slot.
 */
static long scenario_reject_tags(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  write_reg(tick + 16, REG_L2_HOLD, 4095);
  for (int tag = 0; tag <= 64; tag++)
    if (tag < 16)
      validate(6000 + 16 * tag, tag, tag % 8);
    else
      send(6000 + 16 * tag, frame_of((1 << 11) | (tag & 63)));
  opcode(7040, OP_REJECT, 0);
  opcode(7056, OP_REJECT, 20);
  send(10112, frame_of((1 << 11) | 5));
  opcode(10128, OP_REJECT, 5);
  *prompt = (outcomes_t){1, 0, 2, 0, 1};
  *delayed = *prompt;
  return 10500;
}

/*
 * The slot that holds the release of epoch 0. A focal-plane VALIDATE with
 * compensation 1,023 at frame 6,624 claims the old hits at 1,190 to 1,199,
 * and L2_HOLD at 1,000 keeps it until 7,649, past the old epoch's own bound
 * of 6,691. Its REJECT is applied at 6,822, so the slot is skipped, the old
 * hits expire at the release, and the release may come from 6,823. The
 * switch that reaches the unit at 7,012 is accepted once the run word has
 * arrived, and either outcome passes while it is still on its way.
 */
static long scenario_reject_release(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_COMP_FOCAL, 1023);
  tick = write_reg(tick, REG_L2_HOLD, 1000);
  epoch_switch(tick, 1200);
  for (int i = 0; i < 40; i++) add_record(1190 + i % 10, 'P', i, 3 * i, 5 + i % 30, 0);
  send(6624, frame_of((1 << 11) | (1 << 10)));
  opcode(6800, OP_REJECT, 0);
  epoch_switch(6960, 7300);
  opcode(7600, OP_READ, REG_STATUS);
  *prompt = (outcomes_t){1, 0, 0, 0, 1};
  *delayed = *prompt;
  return 8000;
}

/*
 * Slot order in the release gap. Tag 0, a gamma VALIDATE placed at 6,425
 * while L2_HOLD is 2,000, claims no hit of epoch 0 from before the switch
 * at 1,200, and its hold ends at 8,425. Tag 1, a focal-plane VALIDATE with
 * compensation 1,023 placed at 6,649 after L2_HOLD went back to 0, claims
 * the old hits at 1,190 to 1,199. It is complete from 1,842, long before
 * the old epoch's own bound of 6,691, but it is broadcast only after tag 0.
 * The release of epoch 0 therefore comes after 8,425, so the switch that
 * reaches the unit at 7,012 is refused, and a STATUS read at 7,605 shows
 * the lock and the old epoch live whenever its reply arrives.
 *
 * With reject set, a REJECT of tag 0 is applied at 6,791, so tag 0 is
 * skipped from 6,792 and the gap opens there. The switch then lies inside
 * the gap and may be taken or refused.
 */
static long scenario_gap_order(outcomes_t *prompt, outcomes_t *delayed, int reject) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_COMP_FOCAL, 1023);
  tick = write_reg(tick, REG_L2_HOLD, 2000);
  epoch_switch(tick, 1200);
  for (int i = 0; i < 40; i++) add_record(1190 + i % 10, 'P', i, 3 * i, 5 + i % 30, 0);
  send(6400, frame_of((1 << 11) | 0));
  write_reg(6448, REG_L2_HOLD, 0);
  send(6624, frame_of((1 << 11) | (1 << 10) | 1));
  if (reject) opcode(6784, OP_REJECT, 0);
  epoch_switch(6960, 7300);
  opcode(7600, OP_READ, REG_STATUS);
  *prompt = (outcomes_t){reject, 0, 0, 0, reject};
  *delayed = *prompt;
  if (reject) return 11000;

  /* The reply and the refused-access count, through the fine-time expectations */
  expect_reply(REG_STATUS, 0, 0x010F);
  fine_expect.active = 1;
  return 11000;
}

/*
 * Hot pixels that a scenario must end with, checked against the model's
 * own counts: global counters 16 and 17, the sum of counters 3, 4, 5 and
 * 17, the number of pixels left hot and the first of them (256 * source +
 * pixel), and the cases of mel_model_hot_cases that it must have met
 */
typedef struct {
  int active;
  long long sets;
  long long discards;
  long long discard_sum;
  int hot_pixels;
  int hot_pixel;
  int cases;
} hot_expect_t;

static hot_expect_t hot_expect;

/* A pixel hit accepted in tick a, stamped six ticks before */
static void pixel_at(long accept, int dc, int addr) { add_record(accept - 6, 'P', dc, addr, 4, 0); }

/*
 * HOT_LIMIT 2 and an interval of 4,096 ticks from the restart in tick 583.
 * Pixel 37 of double column 2 becomes hot with its third hit (1,256), and
 * the next two are hot discards. The clear reaches the unit in 2,260, so
 * the hit accepted in 2,261 is still judged hot and the one in 2,263
 * counts from zero. Its next hit makes 2, the boundary in 4,679 clears the
 * count, and the third hit after it (4,746) makes the pixel hot again. A
 * second clear reaches the unit in 2,708, and pixel 48 becomes hot with a
 * hit accepted in 2,709, so it stays hot. Pixels 60 and 61 count in the
 * two ticks around the boundary. A hot write to strip group 64 changes
 * nothing. At HOT_LIMIT 0 the hot pixel
 * keeps masking and pixel 50 never counts. The two VALIDATEs at 5,440 and
 * 5,600 claim the hits around the first set, the one at 9,008 those
 * around the second.
 */
static long scenario_hot(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_HOT_INTERVAL, 0x5A5A);
  tick = opcode(tick, OP_READ, REG_HOT_INTERVAL);
  tick = write_reg(tick, REG_HOT_INTERVAL, 2);
  tick = opcode(tick, OP_READ, REG_HOT_INTERVAL);
  tick = write_reg(tick, REG_HOT_LIMIT, 0x0032);
  opcode(tick, OP_READ, REG_HOT_LIMIT);
  for (int i = 0; i < 5; i++) pixel_at(1216 + 20 * i, 2, 37);

  int hot_word = (2 << 8) | MASK_ADDR_HOT | 2;
  tick = write_reg(2000, REG_MASK_ADDR, hot_word);
  tick = opcode(tick, OP_READ, REG_MASK_DATA);
  opcode(tick, OP_READ, REG_MASK_ADDR);
  tick = write_reg(2208, REG_MASK_DATA, 0x0020);
  opcode(tick, OP_READ, REG_MASK_DATA);
  pixel_at(2261, 2, 37);
  pixel_at(2263, 2, 37);
  pixel_at(2406, 2, 37);

  tick = write_reg(2400, REG_MASK_ADDR, (64 << 8) | MASK_ADDR_HOT);
  tick = opcode(tick, OP_READ, REG_MASK_DATA);
  tick = write_reg(tick, REG_MASK_DATA, 0xFFFF);
  tick = write_reg(tick, REG_MASK_ADDR, (64 << 8) | 0x80);
  opcode(tick, OP_READ, REG_MASK_DATA);

  pixel_at(2500, 2, 48);
  pixel_at(2520, 2, 48);
  pixel_at(2709, 2, 48);
  tick = write_reg(2608, REG_MASK_ADDR, (2 << 8) | MASK_ADDR_HOT | 3);
  tick = write_reg(tick, REG_MASK_DATA, 0x0001);
  opcode(tick, OP_READ, REG_MASK_DATA);

  pixel_at(4678, 2, 60);
  pixel_at(4679, 4, 61);
  for (int i = 0; i < 3; i++) pixel_at(4706 + 20 * i, 2, 37);
  validate(5440, 0, 2);
  validate(5600, 1, 2);
  validate(9008, 2, 3);

  tick = 9200;
  static const int selects[4] = {0x210, 0x211, 0x212, 0x21F};
  for (int i = 0; i < 4; i++) {
    tick = write_reg(tick, REG_MON_SEL, selects[i]);
    tick = opcode(tick, OP_READ, REG_MON_DATA_LO);
  }
  write_reg(tick, REG_HOT_LIMIT, 0);
  for (int i = 0; i < 2; i++) pixel_at(9606 + 20 * i, 2, 37);
  for (int i = 0; i < 5; i++) pixel_at(9646 + 20 * i, 2, 50);
  tick = write_reg(9808, REG_MASK_ADDR, hot_word);
  tick = opcode(tick, OP_READ, REG_MASK_DATA);
  opcode(tick, OP_READ, REG_HOT_LIMIT);

  *prompt = (outcomes_t){0, 0, 0, 0, 0};
  *delayed = *prompt;
  hot_expect = (hot_expect_t){1, 3, 5, 5, 2, 2 * 256 + 37, 1 | 2 | 8 | 16 | 32};
  return 10000;
}

/*
 * The release gap of scenario_reject_release without its REJECT, so the
 * slot holds the release of epoch 0 until its trailer has arrived. Pixel 9
 * of double column 5 becomes hot at HOT_LIMIT 1 in epoch 0, and three of
 * its old-epoch hits are accepted from 7,806 on, after the slot is
 * complete. Behind a 5,000-tick lane they are hot discards or no-epoch
 * discards, and the sum of counters 3, 4, 5 and 17 is four either way.
 * While the switch holds the lock, a hot clear of the pixel reaches the
 * unit in 900 and one to the missing source 100 follows, neither refused.
 * The pixel's hits in 1,156 and 1,176 make it hot again, which a read in
 * 1,268 shows. With read set, a MON_DATA_LO read of counter 17 at 8,068
 * narrows the gap.
 */
static long scenario_hot_gap(outcomes_t *prompt, outcomes_t *delayed, int read) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_HOT_LIMIT, 1);
  tick = write_reg(tick, REG_COMP_FOCAL, 1023);
  tick = write_reg(tick, REG_L2_HOLD, 1000);
  epoch_switch(tick, 1200);
  pixel_at(606, 5, 9);
  pixel_at(626, 5, 9);
  pixel_at(706, 5, 9);
  tick = write_reg(800, REG_MASK_ADDR, (5 << 8) | MASK_ADDR_HOT);
  write_reg(tick, REG_MASK_DATA, 0x0200);
  tick = write_reg(1008, REG_MASK_ADDR, (100 << 8) | MASK_ADDR_HOT);
  write_reg(tick, REG_MASK_DATA, 0xFFFF);
  pixel_at(1156, 5, 9);
  pixel_at(1176, 5, 9);
  tick = write_reg(1200, REG_MASK_ADDR, (5 << 8) | MASK_ADDR_HOT);
  opcode(tick, OP_READ, REG_MASK_DATA);
  for (int i = 0; i < 40; i++) add_record(1190 + i % 10, 'P', i, 3 * i, 5 + i % 30, 0);
  for (int i = 0; i < 3; i++) add_record(1100 + 20 * i, 'P', 5, 9, 4, 6700);
  send(6624, frame_of((1 << 11) | (1 << 10)));
  if (read) {
    tick = write_reg(8000, REG_MON_SEL, 0x211);
    opcode(tick, OP_READ, REG_MON_DATA_LO);
  }
  *prompt = (outcomes_t){0, 0, 0, 0, 0};
  *delayed = *prompt;
  hot_expect = (hot_expect_t){1, 2, -1, 4, 1, 5 * 256 + 9, 1 | 2};
  return 9000;
}

/* A pixel hit stamped in tick stamp, offered tot + 2 ticks later */
static void fine_pixel(long stamp, int dc, int addr, int tot, int fine) {
  add_record(stamp, 'P', dc, addr, tot, 0);
  recs[num_recs - 1].fine = fine;
}

static long offset_write(long tick, int dc, int region, int value) {
  tick = write_reg(tick, REG_MASK_ADDR, (dc << 8) | MASK_ADDR_OFFSET | region);
  return write_reg(tick, REG_MASK_DATA, value);
}

static long mask_read(long tick, int mask_addr, int invalid, int data) {
  tick = write_reg(tick, REG_MASK_ADDR, mask_addr);
  expect_reply(REG_MASK_DATA, invalid, data);
  return opcode(tick, OP_READ, REG_MASK_DATA);
}

static long reg_read(long tick, int addr, int data) {
  expect_reply(addr, 0, data);
  return opcode(tick, OP_READ, addr);
}

/*
 * Correction in validated mode. FINE_EN and the offsets of double columns
 * 0 and 1 are written to bank 1 and read back, and a TS_RESET whose frame
 * starts at 2,000 makes bank 1 active from tick 2,023 (bit 0 of the frame
 * at 2,015, plus TS_RESET_DELAY). In that timeline a VALIDATE frame at tick
 * 2,023 + V gives V, and with L = 4,095 and W = 332 it claims V - 4,427 to
 * V - 4,095. The expected words below apply {T_c, F_c} = {T, F} - O by hand:
 *
 *   region  O     T, F = 0     T, F = 15
 *   0       -128  T + 8, 0     T + 8, 15
 *   1       -1    T, 1         T + 1, 0
 *   2       0     T, 0         T, 15
 *   3       +1    T - 1, 15    T, 14
 *   4       +127  T - 8, 1     T - 7, 0
 *
 * Tag 0 (V = 5,209, window 782 to 1,114) takes these at T = 1,000 and the
 * window edges of double column 1, where offset +127 or -128 moves a hit
 * in or out. Writes while the reset holds the lock are refused, three of
 * them counted, and 0x20 then shows bank 0, which the old epoch still uses. Tag 1 (V = 4,201 after the wrap, window 65,310 to 106)
 * takes hits corrected across the wrap. After the release, bank 0 holds
 * the copy of bank 1, and FINE_EN is cleared there. A second TS_RESET at
 * 72,000 starts epoch 2 at 72,023, where the old timeline had reached R =
 * 4,464. Tag 2 (V = 4,201) claims the old epoch's hit stamped at R - 1 with
 * offset -128, corrected to R + 7, and new-epoch hits that keep T and F.
 */
static long scenario_fine(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_FINE_EN, 1);
  tick = reg_read(tick, REG_FINE_EN, 1);
  tick = reg_read(tick, REG_ACT_FINE_EN, 0);
  static const int offsets[7][3] = {{0, 0, 0x80}, {0, 1, 0xFF}, {0, 2, 0x00}, {0, 3, 0x01},
                                    {0, 4, 0x7F}, {1, 0, 0x7F}, {1, 1, 0x80}};
  for (int i = 0; i < 7; i++) tick = offset_write(tick, offsets[i][0], offsets[i][1], offsets[i][2]);

  /* Readback of both banks, a strip group, bits 6 and 5 together, a missing source and the mask bank */
  tick = write_reg(tick, REG_MASK_ADDR, MASK_ADDR_BANK1 | MASK_ADDR_OFFSET);
  tick = reg_read(tick, REG_MASK_ADDR, 0x00A0);
  expect_reply(REG_MASK_DATA, 0, 0x0080);
  tick = opcode(tick, OP_READ, REG_MASK_DATA);
  tick = mask_read(tick, MASK_ADDR_OFFSET | 4, 0, 0);
  tick = mask_read(tick, MASK_ADDR_BANK1 | MASK_ADDR_OFFSET | 4, 0, 0x007F);
  tick = mask_read(tick, (1 << 8) | MASK_ADDR_BANK1 | MASK_ADDR_OFFSET | 1, 0, 0x0080);
  tick = write_reg(tick, REG_MASK_ADDR, (64 << 8) | MASK_ADDR_BANK1 | MASK_ADDR_OFFSET);
  tick = write_reg(tick, REG_MASK_DATA, 0x55);
  expect_reply(REG_MASK_DATA, 0, 0);
  tick = opcode(tick, OP_READ, REG_MASK_DATA);
  tick = write_reg(tick, REG_MASK_ADDR, MASK_ADDR_BANK1 | MASK_ADDR_HOT | MASK_ADDR_OFFSET);
  tick = write_reg(tick, REG_MASK_DATA, 0x33);
  expect_reply(REG_MASK_DATA, 1, 0);
  tick = opcode(tick, OP_READ, REG_MASK_DATA);
  tick = mask_read(tick, (100 << 8) | MASK_ADDR_BANK1 | MASK_ADDR_OFFSET, 1, 0);
  mask_read(tick, MASK_ADDR_BANK1, 0, 0);

  opcode(2000, OP_TS_RESET, 0);
  const long base1 = 2023;

  /* Refused under the lock: an offset, FINE_EN and a strip-group offset, but not bits 6 and 5 */
  tick = offset_write(3008, 0, 0, 0x11);
  tick = write_reg(tick, REG_FINE_EN, 0);
  tick = offset_write(tick, 64, 0, 0x22);
  tick = write_reg(tick, REG_MASK_ADDR, MASK_ADDR_HOT | MASK_ADDR_OFFSET);
  tick = write_reg(tick, REG_MASK_DATA, 0x33);
  tick = mask_read(tick, MASK_ADDR_BANK1 | MASK_ADDR_OFFSET, 0, 0x0080);
  tick = reg_read(tick, REG_FINE_EN, 0);
  reg_read(tick, REG_ACT_FINE_EN, 1);
  fine_expect.refused = 3;

  /* Tag 0: five offsets with F 0 and 15 at T = 1,000, and the window edges */
  for (int region = 0; region < 5; region++) {
    fine_pixel(base1 + 1000, 0, 16 * region, 2, 0);
    fine_pixel(base1 + 1000, 0, 16 * region + 1, 2, 15);
  }
  static const int tag0[10][3] = {{0, 1008, 0},  {1, 1008, 15}, {16, 1000, 1}, {17, 1001, 0},  {32, 1000, 0},
                                  {33, 1000, 15}, {48, 999, 15}, {49, 1000, 14}, {64, 992, 1}, {65, 993, 0}};
  for (int i = 0; i < 10; i++) expect_hit(KIND_VALIDATE, 1, 5209, 0, pixel_word(0, tag0[i][0], 1, tag0[i][2], 2, tag0[i][1]));
  fine_pixel(base1 + 1122, 1, 2, 2, 0);
  fine_pixel(base1 + 790, 1, 3, 2, 0);
  fine_pixel(base1 + 786, 1, 4, 2, 0);
  fine_pixel(base1 + 774, 1, 18, 2, 0);
  fine_pixel(base1 + 1110, 1, 19, 2, 0);
  expect_hit(KIND_VALIDATE, 1, 5209, 0, pixel_word(1, 2, 1, 1, 2, 1114));
  expect_hit(KIND_VALIDATE, 1, 5209, 0, pixel_word(1, 3, 1, 1, 2, 782));
  expect_hit(KIND_VALIDATE, 1, 5209, 0, pixel_word(1, 18, 1, 0, 2, 782));
  fine_expect.absent[fine_expect.num_absent++] = pixel_word(1, 4, 1, 1, 2, 778);
  fine_expect.absent[fine_expect.num_absent++] = pixel_word(1, 19, 1, 0, 2, 1118);
  send(base1 + 5209, frame_of((1 << 11) | 0));

  /* Bank 0 after the release copy, then FINE_EN cleared for the epoch after the second reset */
  tick = mask_read(12000, MASK_ADDR_OFFSET, 0, 0x0080);
  tick = reg_read(tick, REG_FINE_EN, 1);
  tick = write_reg(tick, REG_FINE_EN, 0);
  tick = reg_read(tick, REG_FINE_EN, 0);
  reg_read(tick, REG_ACT_FINE_EN, 1);

  /* Tag 1: across the wrap */
  fine_pixel(base1 + 65530, 0, 0, 2, 0);
  fine_pixel(base1 + 65535, 0, 17, 2, 15);
  fine_pixel(base1 + 65536 + 3, 0, 64, 2, 0);
  fine_pixel(base1 + 65536 + 3, 0, 65, 2, 15);
  expect_hit(KIND_VALIDATE, 1, 4201, 0, pixel_word(0, 0, 1, 0, 2, 2));
  expect_hit(KIND_VALIDATE, 1, 4201, 0, pixel_word(0, 17, 1, 0, 2, 0));
  expect_hit(KIND_VALIDATE, 1, 4201, 0, pixel_word(0, 64, 1, 1, 2, 65531));
  expect_hit(KIND_VALIDATE, 1, 4201, 0, pixel_word(0, 65, 1, 0, 2, 65532));
  send(base1 + 65536 + 4201, frame_of((1 << 11) | 1));

  /* Tag 2: across the second reset */
  opcode(72000, OP_TS_RESET, 0);
  const long base2 = 72023;
  fine_pixel(base2 - 1, 0, 0, 3, 0);
  fine_pixel(base2 - 1, 0, 16, 3, 15);
  fine_pixel(base2 + 2, 0, 64, 2, 5);
  fine_pixel(base2 + 100, 0, 1, 2, 15);
  expect_hit(KIND_VALIDATE, 2, 4201, 0, pixel_word(0, 0, 1, 0, 3, 4471));
  expect_hit(KIND_VALIDATE, 2, 4201, 0, pixel_word(0, 16, 1, 0, 3, 4464));
  expect_hit(KIND_VALIDATE, 2, 4201, 0, pixel_word(0, 64, 0, 5, 2, 2));
  expect_hit(KIND_VALIDATE, 2, 4201, 0, pixel_word(0, 1, 0, 15, 2, 100));
  send(base2 + 4201, frame_of((1 << 11) | 2));

  fine_expect.active = 1;
  *prompt = (outcomes_t){0, 0, 0, 0, 0};
  *delayed = *prompt;
  return 80000;
}

/*
 * Slices across a switch. Bank 1 is triggerless with 256-tick slices and
 * FINE_EN, and a switch at 2,000 makes it epoch 1, whose first slice starts
 * at 1,992. Bank 0 takes the release copy, and a second switch at 10,000
 * starts epoch 2. The old epoch's last slice runs from 9,928 to 10,007
 * (X - 1 + 8), and the new epoch's first slice starts at 9,992 (X - 8). An
 * old-epoch hit at 9,999 with offset -128 corrects to 10,007 and a
 * new-epoch hit at 10,000 with offset +127 to 9,992 with F_c 1, so each lies
 * in the overlap and must arrive in its own epoch's slice only.
 */
static long scenario_fine_slices(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_MODE, 1);
  tick = write_reg(tick, REG_SLICE_LEN, 256);
  tick = write_reg(tick, REG_FINE_EN, 1);
  tick = offset_write(tick, 0, 0, 0x80);
  tick = offset_write(tick, 0, 4, 0x7F);
  epoch_switch(tick, 2000);
  epoch_switch(8000, 10000);

  fine_pixel(9999, 0, 0, 2, 0);
  fine_pixel(10000, 0, 64, 2, 0);
  fine_pixel(10003, 0, 65, 2, 0);
  expect_hit(KIND_SLICE, 1, 9928, 1, pixel_word(0, 0, 1, 0, 2, 10007));
  expect_hit(KIND_SLICE, 2, 9992, 1, pixel_word(0, 64, 0, 1, 2, 9992));
  expect_hit(KIND_SLICE, 2, 9992, 1, pixel_word(0, 65, 0, 1, 2, 9995));

  fine_expect.active = 1;
  *prompt = (outcomes_t){0, 0, 0, 0, 0};
  *delayed = *prompt;
  return 12000;
}

static void expect_slice(int epoch_num, int v, long placed) {
  fine_expect.slices[fine_expect.num_slices].epoch_num = epoch_num;
  fine_expect.slices[fine_expect.num_slices].v = v;
  fine_expect.slices[fine_expect.num_slices++].placed = placed;
}

/*
 * Slice tiling around a switch at 11,300 out of a triggerless epoch that
 * became current at 10,008, both with FINE_EN and 512-tick slices. Epoch 1
 * (triggerless, FINE_EN clear) only carries the line from 1,000 to the
 * switch at 10,008, and each release copies the active bank into the
 * shadow. A slice [s, e] is complete at e + 320 + 16 + 8 and placed on the
 * tick after:
 *
 *   epoch  slice               V       placed
 *   2      [10,000, 10,511]    10,000  10,856
 *   2      [10,512, 11,023]    10,512  11,368
 *   2      [11,024, 11,307]    11,024  11,652
 *   3      [11,292, 11,803]    11,292  12,148
 *   3      [11,804, 12,315]    11,804  12,660
 *
 * With ts_reset set, a TS_RESET framed at 11,280 starts the new timeline at
 * 11,303 instead, so the old epoch's last slice ends at 11,310 (placed at
 * 11,655), and the new slices start at 11,295 and 11,807 (V 65,528 and 504,
 * placed at 12,151 and 12,663). An old-epoch hit on the old epoch's last
 * tick with offset -128 and a new-epoch hit on the new epoch's first tick
 * with offset +127 each arrive once, in the slice of their own epoch.
 */
static long scenario_fine_tiling(outcomes_t *prompt, outcomes_t *delayed, int ts_reset) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_MODE, 1);
  tick = write_reg(tick, REG_SLICE_LEN, 512);
  epoch_switch(tick, 1000);

  tick = write_reg(6608, REG_FINE_EN, 1);
  tick = offset_write(tick, 0, 0, 0x80);
  tick = offset_write(tick, 0, 4, 0x7F);
  epoch_switch(tick, 10008);

  long first_new = ts_reset ? 11303 : 11300;
  if (ts_reset)
    opcode(11280, OP_TS_RESET, 0);
  else
    epoch_switch(10800, 11300);

  fine_pixel(first_new - 1, 0, 0, 2, 0);
  fine_pixel(first_new, 0, 64, 2, 0);
  expect_hit(KIND_SLICE, 2, 11024, 1, pixel_word(0, 0, 0, 0, 2, (int)first_new + 7));
  expect_slice(2, 10000, 10856);
  expect_slice(2, 10512, 11368);
  if (ts_reset) {
    expect_hit(KIND_SLICE, 3, 65528, 1, pixel_word(0, 64, 1, 1, 2, 65528));
    expect_slice(2, 11024, 11655);
    expect_slice(3, 65528, 12151);
    expect_slice(3, 504, 12663);
  } else {
    expect_hit(KIND_SLICE, 3, 11292, 1, pixel_word(0, 64, 1, 1, 2, 11292));
    expect_slice(2, 11024, 11652);
    expect_slice(3, 11292, 12148);
    expect_slice(3, 11804, 12660);
  }

  fine_expect.active = 1;
  *prompt = (outcomes_t){0, 0, 0, 0, 0};
  *delayed = *prompt;
  return 14000;
}

/*
 * Completeness and a released epoch's claims with FINE_EN in both epochs.
 * Epoch 1 (L = 0, W = 20, D_fe = 1,023) becomes current at 1,000, and tag 0
 * (V = 3,008) claims 2,988 to 3,008 of it, complete at 3,008 + 1,023 + 16 +
 * 8 = 4,055. Epoch 1 switches at X = 7,500 to epoch 2 (L = 600, W = 200,
 * D_fe = 320). The D_fe wait allows the release from 8,539 and the validated
 * bound from 7,500 + 8 + 20 + 1,064 = 8,592, so r = 8,592. Tag 1 (V = 7,600)
 * claims the old window 7,580 to 7,600, which starts after X - 1 + 8 and
 * would be complete at 7,600 + 1,023 + 16 + 8 = 8,647. The release drops it
 * from r + 4, so the slot is complete at 8,596. Tag 2 (V = 7,892, phase 4)
 * would complete at 8,939 and is complete at 8,596 too. The events are
 * empty.
 */
static long scenario_fine_release_claims(outcomes_t *prompt, outcomes_t *delayed) {
  long tick = sync_line();
  tick = write_reg(tick + 16, REG_LATENCY, 0);
  tick = write_reg(tick, REG_WINDOW, 20);
  tick = write_reg(tick, REG_DFE, 1023);
  tick = write_reg(tick, REG_FINE_EN, 1);
  epoch_switch(tick, 1000);

  tick = write_reg(6608, REG_LATENCY, 600);
  tick = write_reg(tick, REG_WINDOW, 200);
  tick = write_reg(tick, REG_DFE, 320);
  tick = write_reg(tick, REG_FINE_EN, 1);
  epoch_switch(tick, 7500);

  send(3008, frame_of((1 << 11) | 0));
  send(7600, frame_of((1 << 11) | 1));
  send(7888, frame_of((1 << 11) | (4 << 6) | 2));
  static const long ready[3] = {4055, 8596, 8596};
  for (int tag = 0; tag < 3; tag++) {
    fine_expect.slots[fine_expect.num_slots].tag = tag;
    fine_expect.slots[fine_expect.num_slots++].ready = ready[tag];
  }
  fine_expect.release_epoch = 1;
  fine_expect.release_tick = 8592;

  fine_expect.active = 1;
  *prompt = (outcomes_t){0, 0, 0, 0, 0};
  *delayed = *prompt;
  return 10000;
}

static int build_scenario(const char *name, long *end, outcomes_t *prompt, outcomes_t *delayed) {
  if (!strcmp(name, "reject"))
    *end = scenario_reject(prompt, delayed);
  else if (!strcmp(name, "reject_twice"))
    *end = scenario_reject_twice(prompt, delayed);
  else if (!strcmp(name, "reject_tags"))
    *end = scenario_reject_tags(prompt, delayed);
  else if (!strcmp(name, "reject_release"))
    *end = scenario_reject_release(prompt, delayed);
  else if (!strcmp(name, "gap_order"))
    *end = scenario_gap_order(prompt, delayed, 0);
  else if (!strcmp(name, "gap_order_reject"))
    *end = scenario_gap_order(prompt, delayed, 1);
  else if (!strcmp(name, "hot"))
    *end = scenario_hot(prompt, delayed);
  else if (!strcmp(name, "hot_gap"))
    *end = scenario_hot_gap(prompt, delayed, 0);
  else if (!strcmp(name, "hot_gap_read"))
    *end = scenario_hot_gap(prompt, delayed, 1);
  else if (!strcmp(name, "fine"))
    *end = scenario_fine(prompt, delayed);
  else if (!strcmp(name, "fine_slices"))
    *end = scenario_fine_slices(prompt, delayed);
  else if (!strcmp(name, "fine_tiling"))
    *end = scenario_fine_tiling(prompt, delayed, 0);
  else if (!strcmp(name, "fine_tiling_ts_reset"))
    *end = scenario_fine_tiling(prompt, delayed, 1);
  else if (!strcmp(name, "fine_release_claims"))
    *end = scenario_fine_release_claims(prompt, delayed);
  else
    return 1;
  return 0;
}

static char outcome_error[200];

static int check_hot(void) {
  if (!hot_expect.active) return 0;
  int base = 4 * MEL_NUM_SRC;
  long long sets = mel_model_counter(base + MEL_HOT_SETS);
  long long discards = mel_model_counter(base + MEL_HOT_DISCARDS);
  long long sum = discards;
  for (int k = 3; k <= 5; k++) sum += mel_model_counter(base + k);
  int hot_pixels = 0;
  int first = -1;
  for (int src = 0; src < 64; src++)
    for (int word = 0; word < 16; word++) {
      int bits = mel_model_hot_word(src, word);
      hot_pixels += __builtin_popcount((unsigned)bits);
      if (bits && first < 0) first = 256 * src + 16 * word + __builtin_ctz((unsigned)bits);
    }
  int cases = mel_model_hot_cases();
  long long refused = mel_model_counter(base + 11);
  if (!refused && sets == hot_expect.sets && (hot_expect.discards < 0 || discards == hot_expect.discards) &&
      sum == hot_expect.discard_sum && hot_pixels == hot_expect.hot_pixels && first == hot_expect.hot_pixel &&
      (cases & hot_expect.cases) == hot_expect.cases)
    return 0;
  snprintf(outcome_error, sizeof(outcome_error),
           "hot sets %lld discards %lld discard sum %lld hot pixels %d first %d cases %x refused accesses %lld, "
           "expected %lld %lld %lld %d %d %x 0",
           sets, discards, sum, hot_pixels, first, cases, refused, hot_expect.sets, hot_expect.discards, hot_expect.discard_sum,
           hot_expect.hot_pixels, hot_expect.hot_pixel, hot_expect.cases);
  return 1;
}

static int check_fine(void) {
  if (!fine_expect.active) return 0;
  for (int i = 0; i < fine_expect.num_hits; i++) {
    const fine_hit_t *want = &fine_expect.hits[i];
    int here = 0;
    int anywhere = 0;
    for (int k = 0; k < num_fine_received; k++) {
      if (fine_received[k].word != want->word) continue;
      uint64_t head = fine_received[k].head;
      anywhere++;
      here += get_field(head, 43, 42) == want->kind && get_field(head, 39, 32) == want->epoch_num &&
              get_field(head, 15, 0) == want->v;
    }
    if (here != 1 || (want->once && anywhere != 1)) {
      snprintf(outcome_error, sizeof(outcome_error),
               "pixel word %012llx arrived %d times in the event of kind %d epoch %d V %d and %d times in all",
               (unsigned long long)want->word, here, want->kind, want->epoch_num, want->v, anywhere);
      return 1;
    }
  }
  for (int i = 0; i < fine_expect.num_absent; i++)
    for (int k = 0; k < num_fine_received; k++)
      if (fine_received[k].word == fine_expect.absent[i]) {
        snprintf(outcome_error, sizeof(outcome_error), "pixel word %012llx arrived, but its corrected time lies outside every window",
                 (unsigned long long)fine_expect.absent[i]);
        return 1;
      }
  for (int i = 0; i < fine_expect.num_replies || i < num_fine_replies; i++) {
    uint64_t want = i < fine_expect.num_replies ? fine_expect.replies[i] : 0;
    uint64_t got = i < num_fine_replies ? fine_replies[i] : 0;
    if (want != got) {
      snprintf(outcome_error, sizeof(outcome_error), "register reply %d is %012llx, expected %012llx", i,
               (unsigned long long)got, (unsigned long long)want);
      return 1;
    }
  }
  for (int i = 0; i < fine_expect.num_slices; i++) {
    long placed = -1;
    for (int k = 0; k < mel_exp.num_items; k++) {
      const mel_item *it = &mel_exp.items[k];
      if (it->type == ITEM_EVENT && it->kind == KIND_SLICE && it->epoch_num == fine_expect.slices[i].epoch_num &&
          it->v_ts == fine_expect.slices[i].v)
        placed = (long)it->line_tick;
    }
    if (placed != fine_expect.slices[i].placed) {
      snprintf(outcome_error, sizeof(outcome_error), "slice of epoch %d with V %d placed at tick %ld, expected %ld",
               fine_expect.slices[i].epoch_num, fine_expect.slices[i].v, placed, fine_expect.slices[i].placed);
      return 1;
    }
  }
  for (int i = 0; i < fine_expect.num_slots; i++) {
    long ready = -1;
    for (int k = 0; k < mel_exp.num_items; k++) {
      const mel_item *it = &mel_exp.items[k];
      if (it->type == ITEM_EVENT && it->kind == KIND_VALIDATE && it->evt_num == fine_expect.slots[i].tag)
        ready = (long)it->ready_tick;
    }
    if (ready != fine_expect.slots[i].ready) {
      snprintf(outcome_error, sizeof(outcome_error), "slot of tag %d complete at tick %ld, expected %ld",
               fine_expect.slots[i].tag, ready, fine_expect.slots[i].ready);
      return 1;
    }
  }
  if (fine_expect.release_epoch) {
    const mel_epoch *e = fine_expect.release_epoch < mel_exp.num_epochs ? &mel_exp.epochs[fine_expect.release_epoch] : NULL;
    long released = e ? (long)e->release_tick : -1;
    if (released != fine_expect.release_tick) {
      snprintf(outcome_error, sizeof(outcome_error), "epoch %d released at tick %ld, expected %ld",
               fine_expect.release_epoch, released, fine_expect.release_tick);
      return 1;
    }
  }
  long long refused = mel_model_counter(4 * MEL_NUM_SRC + 11);
  if (refused != fine_expect.refused) {
    snprintf(outcome_error, sizeof(outcome_error), "refused accesses %lld, expected %lld", refused, fine_expect.refused);
    return 1;
  }
  return 0;
}

static int check_outcomes(const outcomes_t *want) {
  outcomes_t got = {mel_check_stat(MEL_STAT_REJECTS_TAKEN), mel_check_stat(MEL_STAT_REJECTS_LATE),
                    mel_check_stat(MEL_STAT_REJECTS_UNMATCHED), mel_check_stat(MEL_STAT_REJECTS_OPEN),
                    mel_check_stat(MEL_STAT_REJECTS_BEFORE_READY)};
  if (!memcmp(&got, want, sizeof(got))) return 0;
  snprintf(outcome_error, sizeof(outcome_error),
           "REJECT outcomes taken %d late %d unmatched %d open %d before ready %d, expected %d %d %d %d %d", got.taken,
           got.late, got.unmatched, got.open, got.before_ready, want->taken, want->late, want->unmatched, want->open,
           want->before_ready);
  return 1;
}

int main(int argc, char **argv) {
  int accept = 0;
  long flip = -1;
  long start_delay = 0;
  if (argc < 2) {
    fprintf(stderr,
            "usage: mel_selftest <stimulus | scenario:name> [-v] [--lag ticks] [--start-delay ticks] [--accept] "
            "[--released-hits] [--flip tick] [--corrupt name]\n");
    return 2;
  }
  for (int i = 2; i < argc; i++) {
    if (!strcmp(argv[i], "-v")) {
      verbose = 1;
    } else if (!strcmp(argv[i], "--accept")) {
      accept = 1;
    } else if (!strcmp(argv[i], "--released-hits")) {
      released_hits = 1;
    } else if (!strcmp(argv[i], "--lag") && i + 1 < argc) {
      lag = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--start-delay") && i + 1 < argc) {
      start_delay = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--flip") && i + 1 < argc) {
      flip = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--corrupt") && i + 1 < argc) {
      i++;
      for (size_t k = 0; k < sizeof(corruptions) / sizeof(corruptions[0]); k++)
        if (!strcmp(argv[i], corruptions[k].name)) corruption = &corruptions[k];
      if (!corruption) {
        fprintf(stderr, "mel_selftest: no corruption named %s\n", argv[i]);
        return 2;
      }
    } else {
      fprintf(stderr, "mel_selftest: unknown option %s\n", argv[i]);
      return 2;
    }
  }
  long end = 0;
  long drain = 20000;
  int exact = 1;
  int scenario = !strncmp(argv[1], "scenario:", 9);
  outcomes_t prompt;
  outcomes_t delayed;
  if (scenario) {
    if (build_scenario(argv[1] + 9, &end, &prompt, &delayed)) {
      fprintf(stderr, "mel_selftest: no scenario named %s\n", argv[1] + 9);
      return 2;
    }
  } else if (read_stimulus(argv[1], &end, &drain, &exact)) {
    return 2;
  }
  long num = num_recs;
  qsort(recs, (size_t)num, sizeof(record_t), by_tick);

  mel_check_config(exact);
  mel_model_stand_in((int)start_delay, (int)lag);
  mel_model_reset(64, 8);

  offer_t *offers = calloc((size_t)num + 1, sizeof(offer_t));
  long num_offers = 0;
  long next_rec = 0;
  long seq = 0;
  long last = end + drain;
  int line_bits[16] = {0};
  long line_until = -1;
  int busy[64] = {0};
  int prompt_group = -1;
  int prompt_bits = 0;
  long prompt_tick = -1;
  long reset_from = -1;
  long origin = 0;
  int bus_errors = 0;
  for (long tick = 0; tick <= last; tick++) {
    /* A reset shows time_bus zero and accepts nothing until the release, two cycles after rst_n rises */
    for (long i = next_rec; i < num && recs[i].tick == tick; i++)
      if (recs[i].kind == 'R') {
        reset_from = tick;
        origin = tick + recs[i].a + 2;
        memset(busy, 0, sizeof(busy));
        prompt_tick = -1;
      }
    int in_reset = reset_from >= 0 && tick < origin;
    if (reset_from >= 0 && tick == origin) {
      mel_model_reset(64, 8);
      reset_from = -1;
    }
    /*
     * The self-test stands in for the block: it takes or refuses a request
     * near a release as told, and --flip inverts the epoch index of one tick
     */
    int bus = in_reset ? 0 : mel_model_time_bus(tick);
    int taken = in_reset ? -1 : mel_model_time_bus_if_accepted(tick);
    int fixed = in_reset ? -1 : mel_model_switch_outcome(tick);
    if (taken >= 0 && (fixed >= 0 ? fixed : accept)) bus = taken;
    if (tick == flip) bus ^= 1 << 16;
    if (!in_reset && mel_model_time_bus_seen(tick, bus) != bus) {
      fprintf(stderr, "selftest: time_bus %05x at tick %ld, model expects %05x\n", bus, tick,
              mel_model_time_bus_seen(tick, bus));
      bus_errors++;
    }
    int bit = 0;
    int raw = -1;

    while (next_rec < num && recs[next_rec].tick == tick) {
      record_t *r = &recs[next_rec++];
      if (r->kind == 'F') {
        for (int i = 0; i < 16; i++) line_bits[i] = (r->a >> (15 - i)) & 1;
        line_until = tick + 15;
      } else if (r->kind == 'B') {
        raw = r->a & 1;
      } else if (r->kind == 'R') {
        continue;
      } else {
        offer_t *o = &offers[num_offers++];
        o->offer = tick + r->c + 2 + r->d;
        o->seq = seq++;
        o->src = r->kind == 'P' ? r->a : 64 + r->a;
        o->addr = r->b;
        o->epoch_idx = bus >> 16;
        o->t = bus & 0xFFFF;
        o->tot = r->c;
        o->fine = r->kind == 'P' ? r->fine : 0;
        if (r->kind == 'S') {
          if (prompt_tick != tick + 1 || prompt_group != r->a) {
            if (prompt_tick >= 0) mel_model_prompt(prompt_tick, prompt_group, prompt_bits);
            prompt_bits = 0;
          }
          prompt_tick = tick + 1;
          prompt_group = r->a;
          prompt_bits |= 1 << r->b;
        }
      }
    }
    if (prompt_tick == tick) {
      if (!in_reset) mel_model_prompt(prompt_tick, prompt_group, prompt_bits);
      prompt_tick = -1;
    }
    if (raw >= 0)
      bit = raw;
    else if (tick <= line_until)
      bit = line_bits[15 - (line_until - tick)];
    else if (line_until >= 0)
      bit = (IDLE_FRAME >> (15 - (tick - line_until - 1) % 16)) & 1;
    if (in_reset) continue;
    mel_model_cmd_bit(tick, bit);

    /* column and strip buses, oldest offer first */
    qsort(offers, (size_t)num_offers, sizeof(offer_t), by_offer);
    int taken_dc[64] = {0};
    int taken_sg[8] = {0};
    long kept = 0;
    for (long i = 0; i < num_offers; i++) {
      offer_t *o = &offers[i];
      int take = 0;
      if (o->offer <= tick) {
        if (o->src < 64 && !busy[o->src] && !taken_dc[o->src]) take = taken_dc[o->src] = 1;
        if (o->src >= 64 && !taken_sg[o->src - 64]) take = taken_sg[o->src - 64] = 1;
      }
      if (take)
        mel_model_hit(tick, o->src, o->addr, o->epoch_idx, o->t, o->tot, o->fine);
      else
        offers[kept++] = *o;
    }
    num_offers = kept;
    for (int d = 0; d < 64; d++) busy[d] = taken_dc[d];

    mel_model_advance(tick);
    drain_words(tick);
  }
  mel_model_finish();
  drain_words(last);
  deliver(last, 1);
  int counters = scenario || mel_exp.num_rejects;
  if (counters) send_global_frame(last);
  int errors = mel_check_end() + bus_errors;
  if (counters) errors += report_counters();

  /* Behind a lag the stream leaves more outcomes open, so the counts are fixed only without one */
  if (scenario && !corruption && !errors && !lag) errors += check_outcomes(start_delay ? &delayed : &prompt);
  if (scenario && !corruption && !errors) errors += check_hot();
  if (scenario && !corruption && !errors) errors += check_fine();
  if (errors && !first_error[0]) {
    snprintf(first_error, sizeof(first_error), "%s", mel_check_message());
    first_error_after = corrupted;
  }
  if (corruption) {
    free(offers);
    free(recs);
    free(queue_word);
    free(queue_tick);
    return corruption_result(argv[1]);
  }
  if (verbose)
    printf("epochs %d refused switches %lld refused writes %lld busy %lld lost %lld\n", mel_exp.num_epochs,
           mel_exp.global_count[10], mel_exp.global_count[11], mel_exp.global_count[1], mel_exp.global_count[2]);
  char name[400];
  int used = snprintf(name, sizeof(name), "%s", argv[1]);
  if (scenario) used += snprintf(name + used, sizeof(name) - (size_t)used, " start_delay %ld lag %ld", start_delay, lag);
  if (mel_exp.num_rejects)
    snprintf(name + used, sizeof(name) - (size_t)used, " rejects taken %d late %d unmatched %d open %d",
             mel_check_stat(MEL_STAT_REJECTS_TAKEN), mel_check_stat(MEL_STAT_REJECTS_LATE),
             mel_check_stat(MEL_STAT_REJECTS_UNMATCHED), mel_check_stat(MEL_STAT_REJECTS_OPEN));
  printf("%s selftest %s events %d hits %d runs %d reads %d wrong_epoch %d lost_validations %d missing %d/%d%s%s\n",
         errors ? "FAIL" : "PASS", name, mel_check_stat(MEL_STAT_EVENTS), mel_check_stat(MEL_STAT_HITS),
         mel_check_stat(MEL_STAT_RUNS), mel_check_stat(MEL_STAT_REG_READS), mel_check_stat(MEL_STAT_WRONG_EPOCH),
         mel_check_stat(MEL_STAT_LOST_VALIDATIONS), mel_check_stat(MEL_STAT_MISSING_HITS),
         mel_check_stat(MEL_STAT_EXPECTED_HITS), errors ? ": " : "",
         !errors ? "" : outcome_error[0] ? outcome_error : mel_check_message());
  free(offers);
  free(recs);
  free(queue_word);
  free(queue_tick);
  return errors ? 1 : 0;
}
