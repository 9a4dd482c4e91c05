/* Melodica-ROC output stream checker */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mel_model_int.h"

#define MAX_EVENT_WORDS 1024
#define MAX_SAMPLES 200000
#define NUM_GLOBAL MEL_NUM_GLOBAL
#define GLOBAL_BASE (4 * MEL_NUM_SRC)
#define NUM_COUNTERS (GLOBAL_BASE + NUM_GLOBAL)
#define TMR_COUNTER (GLOBAL_BASE + 12)
#define REFUSED_ACCESS_COUNTER (GLOBAL_BASE + 11)
#define RESPONSE_QUEUE 4
#define RESPONSE_ENTRY 3
/* Two held blocks per lane and a group being formed, with ample room for stalled strobes */
#define FRAMER_LEAD 1024

/* One event number of one kind, as an event or as part of a run */
typedef struct {
  int kind;
  int number;
  int item;
  int run_flags;
} unit_t;

enum { REPLY_KEPT, REPLY_MAYBE_DROPPED, REPLY_DROPPED };

static struct {
  int exact;
  int no_loss;
  int errors;
  char message[640];
  long long stat[MEL_STAT_COUNT];

  int item_cursor;
  int run_offset;
  int reg_cursor;

  int in_event;
  uint64_t event[MAX_EVENT_WORDS];
  int event_words;

  int svc_left;
  int svc_total;
  int svc_group;
  int svc_seq;
  int svc_sources;
  uint64_t svc_bits[18];

  int seen_kind[3];
  int next_number[3];

  long long *samples;
  int num_samples;

  /* Monitor counters since reset */
  long long counter_sum[NUM_COUNTERS];
  long long counter_low[NUM_COUNTERS];
  int snapshot_taken;
  long long refused_events;
  long long no_epoch_events;

  /* Slots that the chip refused as full, which the model placed */
  int *refused_items;
  int num_refused;
  int cap_refused;
  unsigned char *refused_flag;
  int cap_flags;
  long long refused_truncated[MEL_NUM_SRC];
  long long refused_expired[MEL_NUM_SRC];

  long long truncation_slack[MEL_NUM_SRC];
  int last_event_item;
  long long size_bins[16];

  /* Receipt ticks of the header and trailer of every event */
  int64_t open_head;
  int64_t *span_head;
  int64_t *span_trailer;
  int num_spans;
  int cap_spans;
  long long dropped_replies;

  /* Tick at which each item appeared in the model, for the slots among them */
  int64_t *placed;
  int num_placed;
  int cap_placed;

  /* Tag of the rejected run word received last, until the next record */
  int after_rejected;
  long long rejects_at_snapshot;

  /* Discards of counters 3, 4, 5 and 17 at the snapshot, whose sum a release gap leaves fixed */
  long long discards_at_snapshot;

  /* Sums of the service frames received, for the counters that a frame has reported */
  long long frame_sum[NUM_COUNTERS];
  int frame_seen[NUM_COUNTERS];
} c = {.exact = 1, .last_event_item = -1, .after_rejected = -1};

static int fail(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(c.message, sizeof(c.message), fmt, ap);
  va_end(ap);
  c.errors++;
  c.stat[MEL_STAT_ERRORS] = c.errors;
  return 1;
}

/* Exact setting 2 compares word for word and also fails on any run record or loss word */
void mel_check_config(int exact) {
  c.exact = exact != 0;
  c.no_loss = exact == 2;
}

const char *mel_check_message(void) { return c.message; }

int mel_check_loss_covered(void) { return !c.exact; }

void mel_check_on_reset(void) {
  c.item_cursor = 0;
  c.run_offset = 0;
  c.reg_cursor = 0;
  c.in_event = 0;
  c.event_words = 0;
  c.svc_left = 0;
  memset(c.seen_kind, 0, sizeof(c.seen_kind));
  c.svc_seq = 0;
  memset(c.counter_sum, 0, sizeof(c.counter_sum));
  memset(c.counter_low, 0, sizeof(c.counter_low));
  c.snapshot_taken = 0;
  c.refused_events = 0;
  c.no_epoch_events = 0;
  c.num_refused = 0;
  if (c.refused_flag) memset(c.refused_flag, 0, (size_t)c.cap_flags);
  memset(c.refused_truncated, 0, sizeof(c.refused_truncated));
  memset(c.refused_expired, 0, sizeof(c.refused_expired));
  memset(c.truncation_slack, 0, sizeof(c.truncation_slack));
  c.last_event_item = -1;
  c.num_spans = 0;
  c.dropped_replies = 0;
  c.num_placed = 0;
  c.after_rejected = -1;
  c.rejects_at_snapshot = 0;
  c.discards_at_snapshot = 0;
  memset(c.frame_sum, 0, sizeof(c.frame_sum));
  memset(c.frame_seen, 0, sizeof(c.frame_seen));
}

int mel_check_last_event_item(void) { return c.last_event_item; }

static int field(uint64_t w, int hi, int lo) { return (int)((w >> lo) & ((1ULL << (hi - lo + 1)) - 1)); }

static int number_mod(int kind) { return kind == 0 ? 64 : 65536; }

static int next_unit(unit_t *u);

/* Invariant 3 on the received stream alone, counting each gap once */
static int check_number(int kind, int number) {
  if (kind > 2) return fail("record of unknown kind %d", kind);
  int gap = c.seen_kind[kind] && number != c.next_number[kind];
  int want = c.next_number[kind];
  c.seen_kind[kind] = 1;
  c.next_number[kind] = (number + 1) % number_mod(kind);
  if (!gap) return 0;
  if (kind == KIND_VALIDATE) c.stat[MEL_STAT_LOST_VALIDATIONS] += (number - want) & 63;
  unit_t u;
  if (kind == KIND_VALIDATE && next_unit(&u) && u.kind == kind && u.number == want && !u.run_flags) {
    long long taken = mel_model_reject_before_ready(&mel_exp.items[u.item]);
    if (taken >= 0)
      return fail("kind %d number %d received, %d expected next (tag %d was taken by the REJECT applied at tick %lld "
                  "before its slot could start, so its rejected run word must stand in its place)",
                  kind, number, want, want, taken);
  }
  return fail("kind %d number %d received, %d expected next", kind, number, want);
}

/* Next expected unit in stream order */
static int next_unit(unit_t *u) {
  while (c.item_cursor < mel_exp.num_items) {
    mel_item *it = &mel_exp.items[c.item_cursor];
    if (it->type == ITEM_REG) {
      c.item_cursor++;
      continue;
    }
    if (!it->final) return 0;
    u->kind = it->kind;
    u->item = c.item_cursor;
    if (it->type == ITEM_EVENT) {
      u->number = it->evt_num;
      u->run_flags = 0;
      return 1;
    }
    if (c.run_offset >= it->run_count) {
      c.item_cursor++;
      c.run_offset = 0;
      continue;
    }
    u->number = (it->run_first + c.run_offset) % number_mod(it->kind);
    u->run_flags = it->run_flags;
    return 1;
  }
  return 0;
}

static void consume_unit(void) {
  mel_item *it = &mel_exp.items[c.item_cursor];
  if (it->type == ITEM_EVENT) {
    it->received = 1;
    c.item_cursor++;
    return;
  }
  if (++c.run_offset >= it->run_count) {
    it->received = 1;
    c.item_cursor++;
    c.run_offset = 0;
  }
}

static const mel_epoch *epoch_prev(const mel_epoch *e) {
  if (!e || e == mel_exp.epochs) return NULL;
  return e - 1;
}

/* Invariant 1: the hit lies in its own epoch's window */
static int in_epoch_window(int kind, const mel_epoch *he, const mel_epoch *e, int v, int t) {
  if (kind == KIND_SLICE) {
    if (e != he) return 0;
    return ((t - v) & 0xFFFF) <= e->cfg.slice_len - 1;
  }
  int ve = (int)((v + he->base - e->base) & 0xFFFF);
  return ((ve - e->cfg.latency - t) & 0xFFFF) <= e->cfg.window;
}

/* Only epochs whose mode uses the validation's kind are claimed */
static int claimed_mode(int kind, const mel_epoch *e) {
  static const int mode_of_kind[3] = {MODE_VALIDATED, MODE_SELF, MODE_TRIGGERLESS};
  return e->cfg.mode == mode_of_kind[kind];
}

/* Tick at which a hit was stamped, from the header's V */
static int64_t stamped_tick(int kind, const mel_epoch *he, const mel_epoch *e, int v, int t, int64_t v_abs) {
  if (kind == KIND_SLICE) return v_abs + ((t - v) & 0xFFFF);
  int ve = (int)((v + he->base - e->base) & 0xFFFF);
  return v_abs - e->cfg.latency - ((ve - e->cfg.latency - t) & 0xFFFF);
}

/*
 * The window also places the hit on the tick count, and it must have been
 * stamped while its epoch was current. An index names two epochs over time,
 * so this tells a hit of a released epoch from one of a later epoch that
 * took its index. The tick of V is v_abs. The corrected time can lie up to
 * the epoch's margin outside its lifetime on either side. A stale hit of
 * the index's previous epoch that is accepted from the first tick on is
 * judged by this epoch, so its stamp can also lie up to D_fe before it.
 */
static int in_lifetime(int kind, const mel_epoch *he, const mel_epoch *e, int v, int t, int64_t v_abs) {
  int64_t stamped = stamped_tick(kind, he, e, v, t, v_abs);
  int margin = mel_model_margin(e);
  return stamped >= e->first_tick - e->cfg.dfe - margin &&
         (e->end_tick == INT64_MAX || stamped < e->end_tick + margin);
}

static int in_epoch_claim(int kind, const mel_epoch *he, const mel_epoch *e, int v, int t, int64_t v_abs) {
  return claimed_mode(kind, e) && in_epoch_window(kind, he, e, v, t) && in_lifetime(kind, he, e, v, t, v_abs);
}

/*
 * A hit of the other index belongs to the epoch before the header's, or to
 * the one after it when a self-validation is placed across a switch. The
 * header's own epoch need not be claimed, for example when a VALIDATE
 * arrives in an off epoch while the validated one before it is still live.
 */
static const mel_epoch *hit_epoch(uint64_t head, uint64_t hit, int64_t v_abs) {
  int kind = field(head, 43, 42);
  const mel_epoch *he = mel_model_epoch_by_num(field(head, 39, 32));
  if (!he || kind > KIND_SLICE) return NULL;
  int type = field(hit, 47, 44);
  int idx = type == 2 ? field(hit, 28, 28) : field(hit, 26, 26);
  int t = field(hit, 15, 0);
  int v = field(head, 15, 0);
  if (he->idx == idx) return in_epoch_claim(kind, he, he, v, t, v_abs) ? he : NULL;
  const mel_epoch *before = epoch_prev(he);
  if (before && before->idx == idx && in_epoch_claim(kind, he, before, v, t, v_abs)) return before;
  const mel_epoch *after = he + 1 < mel_exp.epochs + mel_exp.num_epochs ? he + 1 : NULL;
  if (kind == KIND_SELF && after && after->idx == idx && in_epoch_claim(kind, he, after, v, t, v_abs)) return after;
  return NULL;
}

static int in_window(uint64_t head, uint64_t hit, int64_t v_abs) { return hit_epoch(head, hit, v_abs) != NULL; }

int64_t mel_check_hit_stamp(uint64_t head, uint64_t hit, int64_t v_abs, int *dfe) {
  const mel_epoch *e = hit_epoch(head, hit, v_abs);
  if (!e) return -1;
  if (dfe) *dfe = e->cfg.dfe;
  return stamped_tick(field(head, 43, 42), mel_model_epoch_by_num(field(head, 39, 32)), e, field(head, 15, 0),
                      field(hit, 15, 0), v_abs);
}

/*
 * A pixel hit is accepted from its stamp tick to D_fe after it. When the
 * model has the pixel hot over that whole stretch, no acceptance could
 * have stored it, whatever the model's own event holds. The word carries
 * the corrected time, so the raw stamp lies within the margin of it.
 */
static int hot_pixel_hit(uint64_t head, uint64_t hit, int64_t v_abs, int64_t *stamped) {
  int dfe = 0;
  if (field(hit, 47, 44) != 2) return 0;
  *stamped = mel_check_hit_stamp(head, hit, v_abs, &dfe);
  if (*stamped < 0) return 0;
  int margin = mel_model_margin(hit_epoch(head, hit, v_abs));
  return mel_model_hot_covers(field(hit, 43, 37), field(hit, 36, 29), *stamped - margin, *stamped + margin + dfe);
}


/*
 * Tick of the header's V. The model's next slot gives it when its number
 * and V agree with the header. Otherwise we take the tick nearest to the
 * receipt tick that is at most 8,192 ahead of it, since a slot whose claims
 * are all dropped can be complete that long before a self-validation's V.
 */
static int64_t header_tick(uint64_t head) {
  const mel_epoch *he = mel_model_epoch_by_num(field(head, 39, 32));
  int v = field(head, 15, 0);
  unit_t u;
  if (next_unit(&u)) {
    const mel_item *it = &mel_exp.items[u.item];
    if (it->type == ITEM_EVENT && it->kind == field(head, 43, 42) && it->evt_num == field(head, 31, 16) &&
        it->v_ts == v)
      return it->v_abs;
  }
  if (!he) return mel_exp.now;
  int ahead = (v - (int)((mel_exp.now - he->base) & 0xFFFF)) & 0xFFFF;
  if (ahead > 8192) ahead -= 65536;
  return mel_exp.now + ahead;
}

static uint64_t hit_key(uint64_t w) { return w & ~(0xFFULL << 16); }

static int strip_covered(const mel_item *it, uint64_t w) {
  for (int i = 0; i < it->num_hits; i++) {
    uint64_t e = it->hits[i].word;
    if (field(e, 47, 37) != field(w, 47, 37) || field(e, 26, 26) != field(w, 26, 26) ||
        field(e, 15, 0) != field(w, 15, 0))
      continue;
    if (field(w, 36, 32) >= field(e, 36, 32) && field(w, 31, 27) <= field(e, 31, 27)) return 1;
  }
  return 0;
}

static void latency_sample(const mel_item *it) {
  if (it->kind != KIND_VALIDATE || c.num_samples >= MAX_SAMPLES) return;
  if (!c.samples) c.samples = malloc(sizeof(long long) * MAX_SAMPLES);
  if (!c.samples) return;
  c.samples[c.num_samples++] = mel_exp.now - it->line_tick;
}

/* A hit that the model dropped can still have found room in the chip */
static int maybe_hit(const mel_item *it, uint64_t w) {
  for (int i = 0; i < it->num_maybe; i++)
    if (it->maybe[i] == w) return 1;
  return 0;
}

static int check_event(void) {
  uint64_t head = c.event[0];
  uint64_t trailer = c.event[c.event_words - 1];
  int kind = field(head, 43, 42);
  int number = field(head, 31, 16);
  int sent = 0;
  int trunc_sum = 0;
  int over_any = 0;
  int trunc_any = 0;
  int last_src = -1;
  int overflow[MEL_NUM_SRC] = {0};
  int truncated[MEL_NUM_SRC] = {0};
  int has_loss[MEL_NUM_SRC] = {0};
  int sent_by_src[MEL_NUM_SRC] = {0};
  int bad = 0;

  c.stat[MEL_STAT_EVENTS]++;
  int64_t v_abs = header_tick(head);

  /* Framing and invariant 2 */
  for (int i = 1; i < c.event_words - 1; i++) {
    uint64_t w = c.event[i];
    int type = field(w, 47, 44);
    int src = field(w, 43, 37);
    if (src >= MEL_NUM_SRC) return fail("event %d: source %d out of range", number, src);
    if (src < last_src) return fail("event %d: source %d after source %d", number, src, last_src);
    if (type == 4) {
      if (field(w, 36, 32)) return fail("event %d: loss word %012llx with reserved bits", number, (unsigned long long)w);
      if (has_loss[src]) return fail("event %d: two loss words for source %d", number, src);
      has_loss[src] = 1;
      overflow[src] = field(w, 31, 16);
      truncated[src] = field(w, 15, 0);
      if (!overflow[src] && !truncated[src]) return fail("event %d: empty loss word for source %d", number, src);
      over_any |= overflow[src] > 0;
      trunc_any |= truncated[src] > 0;
      trunc_sum += truncated[src];
      last_src = src + 1;
      continue;
    }
    if ((type == 2 && src >= 64) || (type == 3 && src < 64))
      return fail("event %d: hit word type %d from source %d", number, type, src);
    int64_t stamped = -1;
    if (!in_window(head, w, v_abs)) {
      c.stat[MEL_STAT_WRONG_EPOCH]++;
      bad = fail("event %d: hit %012llx outside its window", number, (unsigned long long)w);
    } else if (hot_pixel_hit(head, w, v_abs, &stamped)) {
      bad = fail("event %d: hit %012llx of a hot pixel, stamped in tick %lld after the pixel's set", number,
                 (unsigned long long)w, (long long)stamped);
    }
    for (int j = 1; j < i; j++)
      if (field(c.event[j], 47, 44) != 4 && hit_key(c.event[j]) == hit_key(w))
        return fail("event %d: hit %012llx twice", number, (unsigned long long)w);
    sent++;
    sent_by_src[src]++;
    last_src = src;
  }
  c.stat[MEL_STAT_HITS] += sent;
  c.size_bins[sent / 16 < 16 ? sent / 16 : 15]++;
  if (field(trailer, 41, 40)) return fail("event %d: trailer %012llx with reserved bits", number, (unsigned long long)trailer);
  if (field(trailer, 31, 16) != number) return fail("event %d: trailer number %d", number, field(trailer, 31, 16));
  if (field(trailer, 39, 32) != sent) return fail("event %d: trailer counts %d hits, %d sent", number, field(trailer, 39, 32), sent);
  if (sent > MEL_HIT_CAP) return fail("event %d: %d hits past the cap", number, sent);
  if (field(trailer, 43, 43) != trunc_any || field(trailer, 42, 42) != over_any)
    return fail("event %d: trailer flags %x", number, field(trailer, 43, 40));
  int matched = sent + trunc_sum > 0xFFFF ? 0xFFFF : sent + trunc_sum;
  if (field(trailer, 15, 0) != matched) return fail("event %d: trailer matched %d, words give %d", number, field(trailer, 15, 0), matched);
  if (trunc_any && sent != MEL_HIT_CAP) return fail("event %d: truncated with %d hits sent", number, sent);
  if (check_number(kind, number)) return 1;

  /* Against the model */
  unit_t u;
  if (!next_unit(&u)) return fail("event kind %d number %d not expected (model has nothing final)", kind, number);
  if (u.kind != kind || u.number != number)
    return fail("event kind %d number %d received, kind %d number %d expected", kind, number, u.kind, u.number);
  if (u.run_flags) return fail("event %d received, expected in a run with reasons %x", number, u.run_flags);
  mel_item *it = &mel_exp.items[u.item];
  char why[256];
  if (it->kind == KIND_VALIDATE && mel_model_reject_shown(u.item, SHOWN_EVENT, why, sizeof(why)))
    return fail("event %d: %s", number, why);
  it->shown = SHOWN_EVENT;
  if (it->gap_placed > 0) mel_model_gap_narrow(it->gap_placed - 1, INT64_MAX);
  consume_unit();
  c.last_event_item = u.item;
  latency_sample(it);
  uint64_t words[MAX_EVENT_WORDS];
  mel_model_item_words(it, words, MAX_EVENT_WORDS);
  if (words[0] != head)
    return fail("event %d: header %012llx, expected %012llx", number, (unsigned long long)head, (unsigned long long)words[0]);
  c.stat[MEL_STAT_EXPECTED_HITS] += it->num_hits;

  int position = 0;
  int missing[MEL_NUM_SRC] = {0};
  int expected_sent = 0;
  for (int i = 0; i < it->num_hits; i++) {
    int src = it->hits[i].src;
    int found = 0;
    for (int j = 1; j < c.event_words - 1; j++)
      if (c.event[j] == it->hits[i].word) found = 1;
    if (!found) missing[src]++;
    if (expected_sent < MEL_HIT_CAP) expected_sent++;
  }
  for (int j = 1; j < c.event_words - 1; j++) {
    uint64_t w = c.event[j];
    if (field(w, 47, 44) == 4) continue;
    int src = field(w, 43, 37);
    int k;
    for (k = position; k < it->num_hits; k++)
      if (it->hits[k].word == w) break;
    if (k < it->num_hits) {
      position = k + 1;
      continue;
    }
    if (!c.exact && field(w, 47, 44) == 3 && has_loss[src] && overflow[src] && strip_covered(it, w)) continue;
    if (!c.exact && maybe_hit(it, w)) continue;
    c.stat[MEL_STAT_WRONG_EPOCH]++;
    bad = fail("event %d: hit %012llx not expected here", number, (unsigned long long)w);
  }
  /*
   * Hits that the model dropped itself are in-window hits too. A pixel among
   * them counts as lost unless it arrived, and a strip always does, because
   * its word is not kept.
   */
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    c.stat[MEL_STAT_EXPECTED_HITS] += it->overflow_lo[s];
    c.stat[MEL_STAT_MISSING_HITS] += it->overflow_lo[s];
  }
  for (int i = 0; i < it->num_maybe; i++)
    for (int j = 1; j < c.event_words - 1; j++)
      if (c.event[j] == it->maybe[i]) {
        c.stat[MEL_STAT_MISSING_HITS]--;
        break;
      }
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    int gone = missing[s];
    c.stat[MEL_STAT_MISSING_HITS] += missing[s];
    c.stat[MEL_STAT_OVERFLOW] += overflow[s];
    c.stat[MEL_STAT_TRUNCATED] += truncated[s];
    if (gone > overflow[s] + truncated[s]) {
      c.stat[MEL_STAT_WRONG_EPOCH] += gone - overflow[s] - truncated[s];
      bad = fail("event %d: source %d misses %d hits, loss word covers %d", number, s, gone, overflow[s] + truncated[s]);
    }
    if (c.exact && (overflow[s] < it->overflow_lo[s] || overflow[s] > it->overflow_hi[s]))
      bad = fail("event %d: source %d overflow %d, expected %d to %d", number, s, overflow[s], it->overflow_lo[s], it->overflow_hi[s]);
  }
  if (bad) return 1;

  /* A hit missing in a truncated event lets a later source send one more */
  if (!c.exact) {
    int n = mel_model_item_words(it, words, MAX_EVENT_WORDS);
    int total_missing = 0;
    for (int s = 0; s < MEL_NUM_SRC; s++) total_missing += missing[s];
    for (int i = 1; i < n - 1 && total_missing; i++)
      if (field(words[i], 47, 44) == 4 && field(words[i], 15, 0))
        c.truncation_slack[field(words[i], 43, 37)] += total_missing;
  }
  if (c.exact) {
    int n = mel_model_item_words(it, words, MAX_EVENT_WORDS);
    int hits_only = 0;
    for (int i = 1; i < n - 1; i++)
      if (field(words[i], 47, 44) != 4) hits_only++;
    if (hits_only != sent) return fail("event %d: %d hits sent, %d expected", number, sent, hits_only);
    for (int s = 0; s < MEL_NUM_SRC; s++) {
      int want = 0;
      for (int i = 1; i < n - 1; i++)
        if (field(words[i], 47, 44) == 4 && field(words[i], 43, 37) == s) want = field(words[i], 15, 0);
      if (truncated[s] != want) return fail("event %d: source %d truncated %d, expected %d", number, s, truncated[s], want);
    }
    if (field(trailer, 15, 0) != (it->num_hits > 0xFFFF ? 0xFFFF : it->num_hits))
      return fail("event %d: trailer matched %d, expected %d", number, field(trailer, 15, 0), it->num_hits);
  }
  if (c.no_loss && (over_any || trunc_any))
    return fail("event %d: hits lost to overflow or truncation in a test that must lose none", number);
  return 0;
}

/*
 * A rejected run word stands alone in place of the event of its slot, and
 * settles the outcomes of the REJECTs of that slot
 */
static int check_rejected_run(uint64_t w) {
  int kind = field(w, 43, 42);
  int first = field(w, 31, 16);
  int count = field(w, 15, 0);
  if (field(w, 41, 39) || field(w, 37, 32) || kind != KIND_VALIDATE)
    return fail("rejected run word %012llx with another reason, reserved bits or kind %d", (unsigned long long)w, kind);
  unit_t u;
  if (!next_unit(&u)) return fail("rejected run word of tag %d not expected (model has nothing final)", first);
  mel_item *it = &mel_exp.items[u.item];
  if (u.kind != KIND_VALIDATE || u.number != first || it->type != ITEM_EVENT)
    return fail("rejected run word of tag %d received, kind %d number %d expected", first, u.kind, u.number);
  if (count != 1) return fail("rejected run word of tag %d with count %d", first, count);
  if (check_number(kind, first)) return 1;
  char why[256];
  if (mel_model_reject_shown(u.item, SHOWN_REJECTED, why, sizeof(why))) return fail("%s", why);
  consume_unit();
  c.after_rejected = first;
  return 0;
}

/*
 * A VALIDATE refused as full takes no slot and claims nothing, while the
 * model placed it and keeps its hits claimed. Its truncations never happen
 * either.
 */
static void note_refused(int index) {
  c.refused_items = mel_model_grow(c.refused_items, &c.cap_refused, c.num_refused + 1, sizeof(int));
  c.refused_items[c.num_refused++] = index;

  int old_cap = c.cap_flags;
  c.refused_flag = mel_model_grow(c.refused_flag, &c.cap_flags, index + 1, 1);
  memset(c.refused_flag + old_cap, 0, (size_t)(c.cap_flags - old_cap));
  c.refused_flag[index] = 1;

  const mel_item *it = &mel_exp.items[index];
  for (int h = MEL_HIT_CAP; h < it->num_hits; h++) c.refused_truncated[it->hits[h].src]++;
}

static int is_refused(int index) { return index < c.cap_flags && c.refused_flag[index]; }

/*
 * Hits per source that the model holds claimed only by refused slots, so
 * the chip counts them as expired. A hit that two refused slots share
 * counts once. Slots that may be skipped, or were, hold nothing for certain,
 * and their own slack does not count a hit that a refused slot shares.
 */
static void count_refused_claims(void) {
  long long *claims = c.refused_expired;
  memset(claims, 0, sizeof(c.refused_expired));
  for (int r = 0; r < c.num_refused; r++) {
    const mel_item *it = &mel_exp.items[c.refused_items[r]];
    for (int h = 0; h < it->num_hits; h++) {
      const mel_hit_word *hit = &it->hits[h];
      int held = 0;
      for (int q = 0; q < r && !held; q++) held = mel_model_holds_hit(&mel_exp.items[c.refused_items[q]], hit);
      for (int j = 0; j < mel_exp.num_items && !held; j++) {
        const mel_item *other = &mel_exp.items[j];
        if (other == it || other->type != ITEM_EVENT || !other->num_hits || other->skipped || other->skip_hits ||
            is_refused(j) || !mel_model_claims_overlap(it, other))
          continue;
        held = mel_model_holds_hit(other, hit);
      }
      if (!held) claims[hit->src]++;
    }
  }
}

static int check_run(uint64_t w) {
  int kind = field(w, 43, 42);
  int flags = field(w, 41, 39);
  int first = field(w, 31, 16);
  int count = field(w, 15, 0);
  c.stat[MEL_STAT_RUNS]++;
  if (field(w, 38, 38)) return check_rejected_run(w);
  c.after_rejected = -1;
  if (field(w, 38, 32)) return fail("run %012llx with reserved bits", (unsigned long long)w);
  if (!flags) return fail("run %d+%d without a reason", first, count);
  if (!count) return fail("run %d of length zero", first);

  /* Reasons of the refusals in the run */
  int reasons = 0;
  for (int i = 0; i < count; i++) {
    int number = (first + i) % number_mod(kind);
    if (check_number(kind, number)) return 1;
    unit_t u;
    if (!next_unit(&u)) return fail("run kind %d number %d not expected", kind, number);
    if (u.kind != kind || u.number != number)
      return fail("run kind %d number %d received, kind %d number %d expected", kind, number, u.kind, u.number);
    mel_item *expected = &mel_exp.items[u.item];
    char why[256];
    if (!u.run_flags && expected->kind == KIND_VALIDATE &&
        mel_model_reject_shown(u.item, SHOWN_REFUSED, why, sizeof(why)))
      return fail("%s", why);
    if (u.run_flags) {
      if ((u.run_flags & flags) != u.run_flags)
        return fail("run number %d reasons %x, expected %x", number, flags, u.run_flags);
      reasons |= u.run_flags;
    } else if ((flags & RUN_NO_EPOCH) && expected->gap_placed > 0) {
      /* Placed in the gap after the release, so the block had no validated epoch left */
      mel_model_gap_narrow(0, expected->gap_placed - 2);
      c.no_epoch_events++;
      reasons |= RUN_NO_EPOCH;
    } else if (!(flags & RUN_FULL) || (c.exact && !mel_exp.items[u.item].may_refuse)) {
      return fail("number %d arrived in a run with reasons %x, an event was expected", number, flags);
    } else {
      c.refused_events++;
      note_refused(u.item);
      reasons |= RUN_FULL;
    }
    consume_unit();
  }
  if (flags & ~reasons)
    return fail("run %d+%d with reasons %x, but its numbers were refused for %x", first, count, flags, reasons);
  if (c.no_loss) return fail("run %d+%d with reasons %x in a test that must refuse nothing", first, count, flags);
  return 0;
}

/* Register replies and the four-entry response queue */
static void record_span(void) {
  if (c.num_spans == c.cap_spans) {
    int cap = c.cap_spans ? 2 * c.cap_spans : 256;
    int64_t *head = realloc(c.span_head, sizeof(int64_t) * (size_t)cap);
    if (head) c.span_head = head;
    int64_t *trailer = realloc(c.span_trailer, sizeof(int64_t) * (size_t)cap);
    if (trailer) c.span_trailer = trailer;
    if (!head || !trailer) abort();
    c.cap_spans = cap;
  }
  c.span_head[c.num_spans] = c.open_head;
  c.span_trailer[c.num_spans] = mel_exp.now;
  c.num_spans++;
}

/*
 * A read finds the queue full when four earlier replies are still in it.
 * Replies not yet received may still be queued, so fewer than four of them
 * means the reply is kept. The framer takes replies only between events, so
 * four replies that entered while it was surely inside one event (header
 * received before them, trailer received FRAMER_LEAD ticks after the entry)
 * mean the reply is dropped. Anything between may go either way.
 */
static int reply_verdict(int index) {
  int64_t entry = mel_exp.items[index].read_tick + RESPONSE_ENTRY;
  int waiting = 0;
  for (int i = 0; i < index; i++) {
    const mel_item *r = &mel_exp.items[i];
    if (r->type == ITEM_REG && !r->dropped && (!r->received || r->received_tick > entry)) waiting++;
  }
  if (waiting < RESPONSE_QUEUE) return REPLY_KEPT;

  int s = c.num_spans - 1;
  while (s >= 0 && c.span_head[s] > entry) s--;
  if (s < 0 || c.span_trailer[s] < entry + FRAMER_LEAD) return REPLY_MAYBE_DROPPED;
  int queued = 0;
  for (int i = 0; i < index; i++) {
    const mel_item *r = &mel_exp.items[i];
    if (r->type == ITEM_REG && !r->dropped && r->read_tick + RESPONSE_ENTRY >= c.span_head[s]) queued++;
  }
  return queued >= RESPONSE_QUEUE ? REPLY_DROPPED : REPLY_MAYBE_DROPPED;
}

static void drop_reply(mel_item *it) {
  it->dropped = 1;
  c.dropped_replies++;
}

static int check_reg(uint64_t w) {
  c.stat[MEL_STAT_REG_READS]++;
  for (;;) {
    while (c.reg_cursor < mel_exp.num_items && mel_exp.items[c.reg_cursor].type != ITEM_REG) c.reg_cursor++;
    if (c.reg_cursor >= mel_exp.num_items) return fail("register-read word %012llx not expected", (unsigned long long)w);
    mel_item *it = &mel_exp.items[c.reg_cursor];
    int verdict = reply_verdict(c.reg_cursor);
    if (verdict != REPLY_DROPPED && it->num_replies > 1) {
      int first = -1;
      int last = -1;
      for (int i = 0; i < it->num_replies; i++)
        if (it->reply_word[i] == w) {
          if (first < 0) first = i;
          last = i;
        }
      if (first >= 0) {
        mel_model_gap_narrow(it->reply_from[first], last + 1 < it->num_replies ? it->reply_from[last + 1] - 1 : INT64_MAX);
        it->reg_word = w;
      }
    }
    int in_span = it->reply_span > 0 && (w & ~0xFFFFULL) == (it->reg_word & ~0xFFFFULL) &&
                  (int)((w - it->reg_word) & 0xFFFF) <= it->reply_span;
    if (verdict != REPLY_DROPPED && (w == it->reg_word || in_span)) {
      it->received = 1;
      it->received_tick = mel_exp.now;
      c.reg_cursor++;
      return 0;
    }
    if (verdict == REPLY_KEPT)
      return fail("register read %012llx, expected %012llx", (unsigned long long)w, (unsigned long long)it->reg_word);
    drop_reply(it);
    c.reg_cursor++;
  }
}

/* Replies still missing that the queue may have dropped, counted as dropped when settle is set */
static long long unanswered_drops(int settle) {
  long long count = 0;
  for (int i = c.reg_cursor; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type != ITEM_REG || it->dropped || it->read_tick + RESPONSE_ENTRY + 1 > mel_exp.now) continue;
    if (reply_verdict(i) == REPLY_KEPT) continue;
    count++;
    if (settle) drop_reply(it);
  }
  return count;
}

/*
 * Slots against service frames. The model places a slot in the tick that
 * it steps last, so every item that is new after a step was placed in it.
 */
void mel_check_placements(void) {
  while (c.num_placed < mel_exp.num_items) {
    if (c.num_placed == c.cap_placed) {
      c.cap_placed = c.cap_placed ? 2 * c.cap_placed : 1024;
      c.placed = realloc(c.placed, sizeof(int64_t) * (size_t)c.cap_placed);
      if (!c.placed) abort();
    }
    c.placed[c.num_placed++] = mel_exp.now;
  }
}

/*
 * An event is ready from max(c, p + 4), with c its completeness and p its
 * placement, and a run-only slot from p + 1. The next slot still to arrive
 * waits from R + 2, where R is the latest ready tick of it and every older
 * slot (Output lanes, Word sources and priority).
 */
long long mel_check_next_wait(void) {
  int64_t latest = -1;
  for (int i = 0; i < mel_exp.num_items && i < c.num_placed; i++) {
    const mel_item *it = &mel_exp.items[i];
    if (it->type == ITEM_REG || !it->own_slot) continue;
    int64_t ready = it->type == ITEM_EVENT ? c.placed[i] + 4 : c.placed[i] + 1;
    if (it->type == ITEM_EVENT && mel_model_ready_latest(it) > ready) ready = mel_model_ready_latest(it);
    if (it->type == ITEM_EVENT && it->reject_ready < ready) ready = it->reject_ready;
    if (ready > latest) latest = ready;
    if (!it->received) return latest + 2;
  }
  return -1;
}

/* Service frames */
static int svc_sources(int group, int words) {
  if (group == 15) return words == (24 * NUM_GLOBAL + 43) / 44 ? 0 : -1;
  for (int sources = 1; sources <= 8; sources++)
    if ((96 * sources + 43) / 44 == words) return sources;
  return -1;
}

static long long svc_counter(int k) {
  long long value = 0;
  for (int bit = 0; bit < 24; bit++) {
    int at = 24 * k + bit;
    value |= (long long)((c.svc_bits[at / 44] >> (at % 44)) & 1) << bit;
  }
  return value;
}

static int svc_close(void) {
  int counters = c.svc_group == 15 ? NUM_GLOBAL : 4 * c.svc_sources;
  for (int bit = counters * 24; bit < c.svc_total * 44; bit++)
    if ((c.svc_bits[bit / 44] >> (bit % 44)) & 1) return fail("service frame %d: stream bit %d past the counters", c.svc_seq - 1, bit);
  for (int k = 0; k < counters; k++) {
    int index = GLOBAL_BASE + k;
    if (c.svc_group != 15) {
      int src = mel_model_source_at(8 * c.svc_group + k / 4);
      if (src < 0) continue;
      index = 4 * src + k % 4;
    }
    c.frame_sum[index] += svc_counter(k);
    c.frame_seen[index] = 1;
  }
  return 0;
}

void mel_check_frame_counters(void) {
  for (int i = 0; i < NUM_COUNTERS; i++)
    if (c.frame_seen[i]) c.counter_sum[i] = c.frame_sum[i];
}

static int check_svc_head(uint64_t w) {
  int group = field(w, 43, 40);
  int words = field(w, 39, 32);
  int seq = field(w, 15, 0);
  c.stat[MEL_STAT_SVC_FRAMES]++;
  if (field(w, 31, 16)) return fail("service head %012llx with reserved bits", (unsigned long long)w);
  if (seq != (c.svc_seq & 0xFFFF)) return fail("service frame sequence %d, expected %d", seq, c.svc_seq & 0xFFFF);
  c.svc_seq++;
  int sources = svc_sources(group, words);
  if (sources < 0) return fail("service frame group %d with %d data words", group, words);
  c.svc_group = group;
  c.svc_total = words;
  c.svc_left = words;
  c.svc_sources = sources;
  memset(c.svc_bits, 0, sizeof(c.svc_bits));
  return 0;
}

int mel_check_word(long long word) {
  uint64_t w = (uint64_t)word & 0xFFFFFFFFFFFFULL;
  int type = field(w, 47, 44);
  c.stat[MEL_STAT_WORDS]++;
  if (c.svc_left) {
    if (type != 9) return fail("service data word expected, got %012llx", (unsigned long long)w);
    c.svc_bits[c.svc_total - c.svc_left] = w & 0xFFFFFFFFFFFULL;
    if (--c.svc_left == 0) return svc_close();
    return 0;
  }
  if (c.in_event) {
    if (c.event_words >= MAX_EVENT_WORDS) return fail("event longer than %d words", MAX_EVENT_WORDS);
    c.event[c.event_words++] = w;
    if (type == 2 || type == 3 || type == 4) return 0;
    c.in_event = 0;
    if (type == 5) {
      record_span();
      return check_event();
    }
    return fail("word %012llx inside an event", (unsigned long long)w);
  }
  switch (type) {
    case 0: return 0;
    case 1:
      c.after_rejected = -1;
      c.in_event = 1;
      c.open_head = mel_exp.now;
      c.event[0] = w;
      c.event_words = 1;
      return 0;
    case 6: return check_run(w);
    case 8: return check_svc_head(w);
    case 0xA: return check_reg(w);
    default:
      if ((type == 2 || type == 3 || type == 4) && c.after_rejected >= 0)
        return fail("hit or loss word %012llx after the rejected run word of tag %d", (unsigned long long)w,
                    c.after_rejected);
      return fail("word %012llx outside an event", (unsigned long long)w);
  }
}

static int compare_ll(const void *a, const void *b) {
  long long x = *(const long long *)a;
  long long y = *(const long long *)b;
  return (x > y) - (x < y);
}

int mel_check_end(void) {
  unit_t u;
  if (c.in_event) fail("stream ended inside an event");
  if (c.svc_left) fail("stream ended inside a service frame");
  while (next_unit(&u)) {
    if (u.kind == KIND_VALIDATE) c.stat[MEL_STAT_LOST_VALIDATIONS]++;
    fail("kind %d number %d never received", u.kind, u.number);
    consume_unit();
  }
  if (mel_exp.undecided_unseen)
    fail("%d switch or timestamp reset outcomes decided without time_bus from the testbench", mel_exp.undecided_unseen);
  if (c.errors && mel_exp.gap_bound_unseen) {
    char last[sizeof(c.message)];
    snprintf(last, sizeof(last), "%s", c.message);
    fail("%.400s (%d shadow writes of a release gap were taken as carried out when a switch used the shadow, before "
         "the ports showed their outcome)",
         last, mel_exp.gap_bound_unseen);
  }
  unanswered_drops(1);
  while (c.reg_cursor < mel_exp.num_items) {
    mel_item *it = &mel_exp.items[c.reg_cursor];
    if (it->type == ITEM_REG && !it->dropped) fail("register read %012llx never received", (unsigned long long)it->reg_word);
    c.reg_cursor++;
  }
  if (c.num_samples) {
    qsort(c.samples, (size_t)c.num_samples, sizeof(long long), compare_ll);
    c.stat[MEL_STAT_LATENCY_P50] = c.samples[c.num_samples / 2];
    c.stat[MEL_STAT_LATENCY_P99] = c.samples[(c.num_samples * 99) / 100];
    c.stat[MEL_STAT_LATENCY_MAX] = c.samples[c.num_samples - 1];
  }
  c.stat[MEL_STAT_LATENCY_SAMPLES] = c.num_samples;
  return c.errors;
}

int mel_check_stat(int which) {
  if (which < 0 || which >= MEL_STAT_COUNT) return 0;
  long long v = c.stat[which];
  if (which == MEL_STAT_REJECTS_TAKEN) v = mel_model_reject_count(REJECT_TAKEN, 0);
  if (which == MEL_STAT_REJECTS_LATE) v = mel_model_reject_count(REJECT_LATE, 0);
  if (which == MEL_STAT_REJECTS_UNMATCHED) v = mel_model_reject_count(REJECT_UNMATCHED, 0);
  if (which == MEL_STAT_REJECTS_OPEN)
    v = mel_exp.num_rejects - mel_model_reject_count(REJECT_TAKEN, 0) - mel_model_reject_count(REJECT_LATE, 0) -
        mel_model_reject_count(REJECT_UNMATCHED, 0);
  if (which == MEL_STAT_REJECTS_BEFORE_READY) {
    v = 0;
    for (int i = 0; i < mel_exp.num_rejects; i++) v += mel_exp.rejects[i].before_ready;
  }
  return v > 0x7FFFFFFF ? 0x7FFFFFFF : (int)v;
}

/* Monitor counters */
void mel_check_counter_sum(int index, long long sum) {
  if (index >= 0 && index < NUM_COUNTERS) c.counter_sum[index] = sum;
}

/* Event numbers that the model gave a slot and the chip refused as full */
static long long model_counter(int index) {
  long long value = mel_model_counter(index);
  if (index == GLOBAL_BASE) value -= c.refused_events;
  if (index == GLOBAL_BASE + 1) value += c.refused_events;
  if (index == GLOBAL_BASE) value -= c.no_epoch_events;
  if (index == REFUSED_ACCESS_COUNTER) value += c.dropped_replies;
  return value;
}

/* Counters between which a release gap moves an old-epoch hit */
static const int discard_counters[4] = {3, 4, 5, MEL_HOT_DISCARDS};

void mel_check_counter_snapshot(void) {
  for (int i = 0; i < NUM_COUNTERS; i++) c.counter_low[i] = model_counter(i) - mel_model_counter_behind(i);
  c.rejects_at_snapshot = mel_exp.num_rejects;
  c.discards_at_snapshot = 0;
  for (int k = 0; k < 4; k++) c.discards_at_snapshot += model_counter(GLOBAL_BASE + discard_counters[k]);
  c.snapshot_taken = 1;
}

static const char *counter_name(int index, char *buf, size_t size) {
  static const char *per_source[4] = {"accepted", "overflow", "expired", "truncated"};
  if (index >= GLOBAL_BASE)
    snprintf(buf, size, "global counter %d", index - GLOBAL_BASE);
  else
    snprintf(buf, size, "source %d %s counter", index / 4, per_source[index % 4]);
  return buf;
}

/* Slack of a counter that comes from REJECTs or from bound gap writes, named in a failure */
static void slack_note(int index, char *note, size_t size) {
  note[0] = 0;
  if (index < GLOBAL_BASE && index % 4 == 2 && mel_exp.skip_slack[index / 4])
    snprintf(note, size, " (%lld of them hits that only rejected slots claimed, expired if skipped, not if drained)",
             mel_exp.skip_slack[index / 4]);
  if (index < GLOBAL_BASE && index % 4 == 2 && c.refused_expired[index / 4])
    snprintf(note + strlen(note), size - strlen(note),
             " (%lld of them hits that only VALIDATEs refused as full claimed in the model)",
             c.refused_expired[index / 4]);
  if (index < GLOBAL_BASE && index % 4 == 3 && c.refused_truncated[index / 4])
    snprintf(note + strlen(note), size - strlen(note),
             " (%lld of them truncations of VALIDATEs refused as full, which the chip never made)",
             c.refused_truncated[index / 4]);
  if (index >= GLOBAL_BASE + 13) {
    long long open = mel_exp.num_rejects - mel_model_reject_count(REJECT_TAKEN, 0) -
                     mel_model_reject_count(REJECT_LATE, 0) - mel_model_reject_count(REJECT_UNMATCHED, 0);
    if (open) snprintf(note, size, " (%lld REJECT outcomes that the stream left open)", open);
  }
  if (index == GLOBAL_BASE + 11 && mel_exp.gap_bound_unseen)
    snprintf(note, size,
             " (%d shadow writes of a release gap were taken as carried out when a switch used the shadow, before the "
             "ports showed their outcome)",
             mel_exp.gap_bound_unseen);
}

static int counter_range(int index, long long reported, long long low, long long high) {
  char name[48];
  char note[320];
  if (reported >= low && reported <= high) return 0;
  slack_note(index, note, sizeof(note));
  if (low == high)
    return fail("%s reported %lld in service frames, model counts %lld%s", counter_name(index, name, sizeof(name)),
                reported, high, note);
  return fail("%s reported %lld in service frames, model counts %lld to %lld%s",
              counter_name(index, name, sizeof(name)), reported, low, high, note);
}

/*
 * Below overflow every counter is checked alone. At full load the chip's
 * buffers can drop a few hits that the model stored or store a few that it
 * dropped, so a source's other counters may move by as much as its overflow
 * count differs, and a double column still accepts or drops every hit
 * exactly once.
 */
static int check_source(int src, int final_check) {
  const long long *r = &c.counter_sum[4 * src];
  long long high[4];
  long long low[4];
  for (int k = 0; k < 4; k++) {
    high[k] = model_counter(4 * src + k);
    low[k] = final_check ? c.counter_low[4 * src + k] : 0;
  }
  high[2] += c.refused_expired[src];
  low[3] -= c.refused_truncated[src];
  if (c.exact) {
    int bad = 0;
    for (int k = 0; k < 4; k++)
      bad |= counter_range(4 * src + k, r[k], low[k], high[k] + mel_model_counter_ahead(4 * src + k));
    return bad;
  }
  if (!final_check) return 0;
  long long slack = r[1] > high[1] ? r[1] - high[1] : high[1] - r[1];
  int bad = 0;
  if (src < MEL_NUM_DC_MAX && (r[0] + r[1] < low[0] + low[1] || r[0] + r[1] > high[0] + high[1]))
    bad = fail("source %d accepted %lld and overflow %lld in service frames, model counts %lld hits in all", src, r[0],
               r[1], high[0] + high[1]);
  bad |= counter_range(4 * src, r[0], low[0] - slack, high[0] + slack);
  bad |= counter_range(4 * src + 2, r[2], low[2] - slack, high[2] + slack + mel_exp.skip_slack[src]);
  bad |= counter_range(4 * src + 3, r[3], low[3] - c.truncation_slack[src], high[3]);
  return bad;
}

/* The run's figures, appended to a counter failure at the end so that a failing run still reports them */
static void append_figures(void) {
  size_t used = strlen(c.message);
  int n = c.num_samples;
  long long *samples = n ? malloc(sizeof(long long) * (size_t)n) : NULL;
  if (!samples) n = 0;
  if (n) memcpy(samples, c.samples, sizeof(long long) * (size_t)n);
  if (n) qsort(samples, (size_t)n, sizeof(long long), compare_ll);
  used += (size_t)snprintf(c.message + used, sizeof(c.message) - used,
                           "; figures: loss=%lld/%lld validations=%d latency_p99=%lld latency_max=%lld event_hits",
                           c.stat[MEL_STAT_MISSING_HITS], c.stat[MEL_STAT_EXPECTED_HITS], n,
                           n ? samples[(n * 99 + 99) / 100 - 1] : -1, n ? samples[n - 1] : -1);
  for (int i = 0; i < 16 && used < sizeof(c.message); i++)
    if (c.size_bins[i])
      used += (size_t)snprintf(c.message + used, sizeof(c.message) - used, " %d-%d:%lld", 16 * i, 16 * i + 15,
                               c.size_bins[i]);
  free(samples);
}

int mel_check_counters(int final_check) {
  int bad = 0;
  if (final_check && !c.snapshot_taken) return fail("counter check at the end without a snapshot");
  long long unanswered = unanswered_drops(final_check);
  count_refused_claims();
  for (int src = 0; src < MEL_NUM_SRC; src++) bad |= check_source(src, final_check);

  /* An old-epoch hit of a release gap counts once in one of the discard counters, whatever the release tick */
  long long discards = 0;
  long long discards_high = 0;
  for (int k = 0; k < 4; k++) {
    discards += c.counter_sum[GLOBAL_BASE + discard_counters[k]];
    discards_high += model_counter(GLOBAL_BASE + discard_counters[k]);
  }
  long long discards_low = final_check ? c.discards_at_snapshot : 0;
  if (discards < discards_low || discards > discards_high)
    bad |= fail("global counters 3, 4, 5 and 17 report %lld discards in service frames, model counts %lld to %lld",
                discards, discards_low, discards_high);
  for (int k = 0; k < NUM_GLOBAL; k++) {
    int index = GLOBAL_BASE + k;
    if (index == TMR_COUNTER) continue;
    long long high = model_counter(index) + mel_model_counter_ahead(index) +
                     (index == REFUSED_ACCESS_COUNTER && !final_check ? unanswered : 0);
    bad |= counter_range(index, c.counter_sum[index], final_check ? c.counter_low[index] : 0, high);
  }

  /* Every REJECT applied has exactly one outcome */
  long long outcomes = c.counter_sum[GLOBAL_BASE + 13] + c.counter_sum[GLOBAL_BASE + 14] + c.counter_sum[GLOBAL_BASE + 15];
  long long applied_low = final_check ? c.rejects_at_snapshot : 0;
  if (outcomes < applied_low || outcomes > mel_exp.num_rejects)
    bad |= fail("global counters 13 to 15 report %lld REJECT outcomes in service frames, %lld to %d REJECTs applied",
                outcomes, applied_low, mel_exp.num_rejects);
  if (bad && final_check) append_figures();
  return bad;
}

/*
 * Bound on the sums after a service frame that the monitor must have built
 * by a known tick, taken from the model's counts in that tick. Global
 * counters 0, 1 and 11 are left out, because the checker adjusts them from
 * runs and replies that can arrive after the bound is taken.
 */
static long long counter_bound[NUM_COUNTERS];

void mel_check_counter_bound(void) {
  for (int i = 0; i < NUM_COUNTERS; i++) counter_bound[i] = mel_model_counter(i) + mel_model_counter_ahead(i);
}

int mel_check_counter_bound_sums(long long built_by) {
  char name[48];
  if (!c.exact) return 0;
  count_refused_claims();
  for (int i = 0; i < NUM_COUNTERS; i++) {
    if (i == GLOBAL_BASE || i == GLOBAL_BASE + 1 || i == REFUSED_ACCESS_COUNTER || i == TMR_COUNTER) continue;
    long long bound = counter_bound[i] + (i < GLOBAL_BASE && i % 4 == 2 ? c.refused_expired[i / 4] : 0);
    if (c.counter_sum[i] > bound)
      return fail("%s reported %lld in service frames, but the frame was due to be built by tick %lld, "
                  "when the model allowed %lld",
                  counter_name(i, name, sizeof(name)), c.counter_sum[i], built_by, bound);
  }
  return 0;
}
