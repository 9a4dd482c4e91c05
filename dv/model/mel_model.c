/* Melodica-ROC transaction-level reference model */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mel_crc.h"
#include "mel_model_int.h"

#define TS_MASK 0xFFFF
#define NEVER INT64_MAX
#define SYNC_FRAME 0x173D
#define IDLE_FRAME 0x0BC9
#define SYNC_PAYLOAD 0x73
#define IDLE_PAYLOAD 0xBC
#define LOCK_SYNCS 4
#define UNLOCK_ERRORS 4
#define DECODE_DELAY 5
#define TIMEBASE_DELAY 3
#define REJECT_APPLY 7
#define L2_HOLD_MASK 0xFFF
#define HORIZON_MARGIN 32
/* The horizon bounds a future VALIDATE with the largest compensation, not the registers */
#define HORIZON_COMP 1023
#define RELEASE_LAG 8
#define STALE_TICKS 70000
#define HOT_LIMIT_MASK 0xF
#define HOT_INTERVAL_BASE 10
#define HOT_INTERVAL_MAX 10
#define HOT_COUNT_MAX 15
#define HOT_CLEAR_DELAY 2
#define HOT_RESTART_DELAY 3
#define HOT_RUNS 8
#define MASK_ADDR_HOT 0x40
#define MASK_ADDR_OFFSET 0x20
#define MASK_ADDR_BITS 0x7FEF
#define REG_FINE_EN 0x20
#define REG_ACT_FINE_EN 0x28
#define FINE_FIELD 8

/* Hot-pixel cases met since reset, bits as in mel_model_hot_cases */
#define HOT_CASE_SET 1
#define HOT_CASE_DISCARD 2
#define HOT_CASE_OLD_DISCARD 4
#define HOT_CASE_SET_WINS 8
#define HOT_CASE_BEFORE_CLEAR 16
#define HOT_CASE_CLEAR_CYCLE 32

mel_expect mel_exp;

typedef struct {
  int64_t acc;
  int64_t tx;
  int addr;
  int last;
  int tot;
  int fine;
  int epoch;
  int claimed;
  int expired;
  int64_t hold;
} mel_entry;

typedef struct {
  mel_entry *list;
  int num;
  int cap;
} mel_entries;

/* Drop record of one epoch, kept on the tick count */
typedef struct {
  int epoch;
  int64_t first;
  int64_t last;
  int count;
  int used;
} mel_record;

#define RECORDS_PER_SOURCE 4

typedef struct {
  int epoch;
  int64_t tx;
  int first;
  int last;
  int tot;
  int64_t close_tick;
} mel_cluster;

typedef struct {
  int64_t tick;
  int kind;
  int prio;
  long long seq;
  int vsrc;
  int tag;
  int lost;
  int lost_only;
  int64_t v_abs;
  int v_ts;
  int epoch_num;
  int lanes_m1;
  int epoch;
  int64_t slice_start;
  int slice_width;
  int64_t line_tick;
} mel_request;

typedef struct {
  int64_t tick;
  int what;
  int a;
  int b;
  int c;
  int64_t line_tick;
} mel_action;

enum { ACT_CMD, ACT_WRITE_APPLY, ACT_LOCK, ACT_UNLOCK, ACT_VALREQ, ACT_TOGGLE, ACT_REJECT, ACT_HOT_CLEAR };
enum { CMD_VALIDATE, CMD_TS_RESET, CMD_SWITCH, CMD_WRITE, CMD_READ };

static struct {
  int num_dc;
  int num_sg;
  int64_t origin;
  int origin_known;
  int64_t done;
  int finished;
  int64_t pending_tick;
  long long seq;

  /* decoder */
  uint32_t shift;
  int locked;
  int64_t next_check;
  int sync_count;
  int crc_errors;
  int open_op;
  int open_payload;
  int open_count;
  int open_data;
  int expected_tag;

  /* registers and banks */
  int comp_gamma;
  int comp_focal;
  int l2_hold;
  int svc_interval;
  int svc_max_defer;
  int mask_addr;
  int mon_sel;
  long long mon_snapshot;
  mel_bank bank[2];
  uint16_t mask[2][MEL_NUM_SRC][16];
  int8_t offset[2][MEL_NUM_DC_MAX][MEL_REGIONS];
  int lock;

  /* timebase */
  int cur_idx;
  int epoch_of_idx[2];

  /* sources */
  mel_entries entries[MEL_NUM_SRC];
  mel_entries drops[MEL_NUM_SRC];
  mel_record records[MEL_NUM_SRC][RECORDS_PER_SOURCE];
  mel_cluster clusters[MEL_NUM_SG_MAX][MEL_CLUSTER_TABLE];
  int num_clusters[MEL_NUM_SG_MAX];
  mel_cluster closing[MEL_NUM_SG_MAX][256];
  int num_closing[MEL_NUM_SG_MAX];
  long long src_count[MEL_NUM_SRC][4];
  int expiry_cursor[MEL_NUM_SRC];
  int first_open_item;

  /* validations */
  int self_counter;
  int slice_counter;

  /* Tag records: the item of the latest placement plus one, 0 for NONE */
  int tag_item[64];

  int64_t holdoff_until;
  mel_request *requests;
  int num_requests;
  int cap_requests;
  int num_prompts;
  int64_t prompt_tick[64];
  int prompt_bits[64][MEL_NUM_SG_MAX];

  /* inputs waiting for their tick */
  mel_action *actions;
  int num_actions;
  int cap_actions;
  struct {
    int64_t tick;
    int src;
    int addr;
    int epoch_idx;
    int t;
    int tot;
    int fine;
  } *hits;
  int num_hits;
  int cap_hits;
  int8_t *bits;
  int64_t bits_from;
  int num_bits;
  int cap_bits;

  /*
   * Hot pixels. An interval run starts in tick start, with boundaries every
   * period ticks from there, and judges its hits against its limit. A count
   * belongs to the interval that starts in tick key.
   */
  int hot_limit;
  int hot_interval;
  int hot_cases;
  struct {
    int64_t start;
    int64_t period;
    int limit;
  } hot_runs[HOT_RUNS];
  int num_hot_runs;
  uint8_t hot_count[MEL_NUM_DC_MAX][256];
  int64_t hot_key[MEL_NUM_DC_MAX][256];
  uint8_t hot[MEL_NUM_DC_MAX][256];
  int64_t hot_since[MEL_NUM_DC_MAX][256];

  /* Every stretch of acceptance ticks in which a pixel was hot, from the tick after its set */
  struct {
    int src;
    int addr;
    int64_t first;
    int64_t end;
  } *hot_spans;
  int num_hot_spans;
  int cap_hot_spans;

  /* export cursor for mel_model_next_word */
  int export_item;
  int export_word;

  /* A switch or timestamp reset that time_bus decides */
  struct {
    int active;
    int ts_reset;
    int64_t request;
    int64_t decide;
    int old;
    int outcome;
  } undecided;
} m;

/* The self-test's stand-in block, kept across resets */
static struct {
  int start_delay;
  int lag;
} stand_in;

#define GAP_WRITES 64
#define GAP_HITS 4096
enum { WRITE_PENDING, WRITE_CARRIED, WRITE_REFUSED };

/*
 * The release gap of one old epoch. The block releases in some tick r of
 * [lo, hi], and every request whose threshold lies inside that interval
 * waits for the ports to show its outcome. Shadow writes from the gap on are
 * kept in order, so the shadow can be rebuilt from the release copy
 * whenever one of them is decided.
 */
static struct {
  int open;
  int old;
  int64_t lo;
  int64_t hi;
  int64_t seen_lo;
  int copied;
  mel_bank base;
  uint16_t base_mask[MEL_NUM_SRC][16];
  int8_t base_offset[MEL_NUM_DC_MAX][MEL_REGIONS];
  struct {
    int64_t n;
    int addr;
    int data;
    int mask_addr;
    int state;
  } writes[GAP_WRITES];
  int num_writes;
  struct {
    int64_t tick;
    int counter;
  } hits[GAP_HITS];
  int num_hits;
} gap;

enum { OUTCOME_UNSEEN, OUTCOME_ACCEPTED, OUTCOME_REFUSED };

/* Helpers */
void *mel_model_grow(void *ptr, int *cap, int need, size_t size) {
  if (need <= *cap) return ptr;
  int next = *cap ? *cap * 2 : 64;
  while (next < need) next *= 2;
  void *p = realloc(ptr, (size_t)next * size);
  if (!p) abort();
  *cap = next;
  return p;
}

static mel_epoch *epoch_at(int id) { return id >= 0 ? &mel_exp.epochs[id] : NULL; }

static int ts_of(int id, int64_t tick) { return (int)((tick - mel_exp.epochs[id].base) & TS_MASK); }

static int live_at(int id, int64_t tick) {
  mel_epoch *e = epoch_at(id);
  return e && e->first_tick <= tick && tick < e->release_tick;
}

static int cur_epoch(void) { return m.epoch_of_idx[m.cur_idx]; }

static void schedule(int64_t tick, int what, int a, int b, int c, int64_t line_tick) {
  m.actions = mel_model_grow(m.actions, &m.cap_actions, m.num_actions + 1, sizeof(*m.actions));
  mel_action *act = &m.actions[m.num_actions++];
  act->tick = tick;
  act->what = what;
  act->a = a;
  act->b = b;
  act->c = c;
  act->line_tick = line_tick;
}

static mel_item *new_item(int type) {
  mel_exp.items = mel_model_grow(mel_exp.items, &mel_exp.cap_items, mel_exp.num_items + 1, sizeof(mel_item));
  mel_item *it = &mel_exp.items[mel_exp.num_items++];
  memset(it, 0, sizeof(*it));
  it->type = type;
  it->placed_tick = mel_exp.now;
  it->hold_end = mel_exp.now;
  it->reject_ready = NEVER;
  return it;
}

static int new_epoch(int idx, int64_t first_tick, int64_t base, int num) {
  mel_exp.epochs = realloc(mel_exp.epochs, sizeof(mel_epoch) * (size_t)(mel_exp.num_epochs + 1));
  if (!mel_exp.epochs) abort();
  int id = mel_exp.num_epochs++;
  mel_epoch *e = &mel_exp.epochs[id];
  memset(e, 0, sizeof(*e));
  e->num = num & 0xFF;
  e->idx = idx;
  e->base = base;
  e->first_tick = first_tick;
  e->end_tick = NEVER;
  e->release_tick = NEVER;
  e->release_earliest = NEVER;
  e->live = 1;
  e->cfg = m.bank[idx];
  memcpy(e->mask, m.mask[idx], sizeof(e->mask));
  memcpy(e->offset, m.offset[idx], sizeof(e->offset));

  /* The first slice reaches back over the hits that the offsets move before the epoch's first tick */
  e->next_slice = first_tick - mel_model_margin(e);
  m.epoch_of_idx[idx] = id;
  return id;
}

int mel_model_margin(const mel_epoch *e) { return e && e->cfg.fine_en ? MEL_OFF_MARGIN : 0; }

static int margin_of(int id) { return mel_model_margin(epoch_at(id)); }

const mel_epoch *mel_model_epoch_by_num(int num) {
  for (int i = mel_exp.num_epochs - 1; i >= 0; i--)
    if (mel_exp.epochs[i].num == (num & 0xFF)) return &mel_exp.epochs[i];
  return NULL;
}

/* Reset */
static void free_state(void) {
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    free(m.entries[s].list);
    free(m.drops[s].list);
  }
  for (int i = 0; i < mel_exp.num_items; i++) {
    free(mel_exp.items[i].hits);
    free(mel_exp.items[i].maybe);
    free(mel_exp.items[i].skip_hits);
  }
  free(mel_exp.items);
  free(mel_exp.rejects);
  free(mel_exp.epochs);
  free(m.requests);
  free(m.actions);
  free(m.hits);
  free(m.bits);
  free(m.hot_spans);
}

static const mel_bank bank_default = {4095, 332, MODE_VALIDATED, 0, 320, 512, 4200, 64, 0};

void mel_model_reset(int num_dc, int num_sg) {
  free_state();
  memset(&m, 0, sizeof(m));
  memset(&mel_exp, 0, sizeof(mel_exp));
  m.num_dc = num_dc > MEL_NUM_DC_MAX ? MEL_NUM_DC_MAX : num_dc;
  m.num_sg = num_sg > MEL_NUM_SG_MAX ? MEL_NUM_SG_MAX : num_sg;
  m.done = -1;
  m.next_check = 12;
  m.svc_max_defer = 0x1000;
  m.bank[0] = bank_default;
  m.bank[1] = bank_default;
  m.epoch_of_idx[1] = -1;
  new_epoch(0, 0, 0, 0);
  m.holdoff_until = -1;
  m.hot_runs[0].period = 1 << HOT_INTERVAL_BASE;
  m.num_hot_runs = 1;
  mel_check_on_reset();
}

static int64_t local_tick(long long tick) {
  if (!m.origin_known) {
    m.origin = tick;
    m.origin_known = 1;
  }
  return tick - m.origin;
}

/* Registers */
static int reg_mapped(int addr) {
  return addr <= 0x0D || (addr >= 0x10 && addr <= 0x1F) || addr == REG_FINE_EN || addr == REG_ACT_FINE_EN;
}

static int shadow_field(int addr) { return (addr >= 0x10 && addr <= 0x17) || addr == REG_FINE_EN; }

/* Field of an epoch register, shadow or active */
static int field_of(int addr) {
  if (addr == REG_FINE_EN || addr == REG_ACT_FINE_EN) return FINE_FIELD;
  return addr >= 0x18 ? addr - 0x18 : addr - 0x10;
}

static int bank_field(const mel_bank *b, int field) {
  switch (field) {
    case 0: return b->latency;
    case 1: return b->window;
    case 2: return b->mode;
    case 3: return b->lanes_m1;
    case 4: return b->dfe;
    case 5: return b->slice_len;
    case 6: return b->self_delay;
    case 7: return b->self_holdoff;
    default: return b->fine_en;
  }
}

static void bank_write(mel_bank *b, int field, int data) {
  switch (field) {
    case 0: b->latency = data & 0xFFF; break;
    case 1: b->window = data & 0x3FF; break;
    case 2: b->mode = data & 3; break;
    case 3: b->lanes_m1 = data & 3; break;
    case 4: b->dfe = data & 0x3FF; break;
    case 5: {
      int v = data & 0xFFFF;
      b->slice_len = v < 256 ? 256 : v > 1024 ? 1024 : v;
      break;
    }
    case 6: b->self_delay = data & 0x1FFF; break;
    case 7: b->self_holdoff = data & 0x3FF; break;
    default: b->fine_en = data & 1; break;
  }
}

static int src_present(int src) {
  return (src < MEL_NUM_DC_MAX && src < m.num_dc) || (src >= 64 && src < 64 + m.num_sg);
}

static long long reject_counted(int counter, int64_t n, int *open);

static long long counter_value(int sel) {
  if (sel & 0x200) {
    int idx = sel & 0x1F;
    if (idx >= MEL_NUM_GLOBAL) return 0;
    if (idx >= 13 && idx <= 15) return reject_counted(idx, mel_exp.now, NULL);
    return mel_exp.global_count[idx];
  }
  int src = (sel >> 2) & 0x7F;
  if (!src_present(src)) return 0;
  return m.src_count[src][sel & 3];
}

/* Epoch index, number and old-epoch flag of tick n + 1, as STATUS and the bank choice show them */
typedef struct {
  int idx;
  int num;
  int old_live;
} mel_epoch_view;

static int release_due(int id, int64_t tick);
static int gap_held(int64_t threshold);
static int gap_applies(int id);
static void gap_write(int64_t n, int addr, int data, int state);
static void bank_write(mel_bank *b, int field, int data);

static mel_epoch_view epoch_next_tick(int64_t n) {
  mel_epoch_view view;
  view.idx = m.cur_idx;
  view.num = epoch_at(cur_epoch())->num;
  int old = m.epoch_of_idx[!m.cur_idx];
  view.old_live = live_at(old, n + 1);

  /* A release that step() makes on tick n + 1 already shows */
  if (view.old_live && release_due(old, n + 1)) view.old_live = 0;

  for (int i = 0; i < m.num_actions; i++)
    if (m.actions[i].what == ACT_TOGGLE && m.actions[i].tick == n + 1) {
      view.idx = !view.idx;
      view.num = (view.num + 1) & 0xFF;
      view.old_live = 1;
    }
  return view;
}

static int gap_pending_writes(void) {
  int pending = 0;
  for (int i = 0; i < gap.num_writes; i++) pending += gap.writes[i].state == WRITE_PENDING;
  return pending;
}

static int gap_discard_index(int index) { return index == 3 || index == 4 || index == 5 || index == MEL_HOT_DISCARDS; }

/* Data of a read in tick n if the block released the old epoch in tick r */
static int gap_reply(int64_t n, int addr, int64_t r, int data, const mel_epoch_view *next) {
  int holding = !gap.copied;
  int shadow = epoch_at(gap.old)->idx;
  if (addr == 0x01) {
    if (!holding) return data;
    int relocked = m.undecided.active && m.undecided.request < n && r <= m.undecided.request - 1;
    int lock = r >= n || relocked;
    return (data & ~0xC) | (lock << 2) | ((r >= n + 2) << 3);
  }
  if (addr == 0x0B) {
    if (!(m.mon_sel & 0x200)) return data;
    int index = m.mon_sel & 0x1F;
    long long value = counter_value(m.mon_sel);
    if (index == 10 && m.undecided.active && m.undecided.outcome == OUTCOME_UNSEEN &&
        m.undecided.request + 3 <= n && r >= m.undecided.request)
      value++;
    for (int i = 0; index == 11 && i < gap.num_writes; i++)
      if (gap.writes[i].state == WRITE_PENDING && gap.writes[i].n + 6 <= n && r >= gap.writes[i].n) value++;

    /* A gap hit accepted in or after the release is a no-epoch discard */
    for (int i = 0; gap_discard_index(index) && i < gap.num_hits; i++) {
      if (r > gap.hits[i].tick) continue;
      if (index == 5) value++;
      if (index == gap.hits[i].counter) value--;
    }
    return (int)(value & 0xFFFF);
  }
  int mask_read = addr == 0x09;
  if (mask_read && (m.mask_addr & MASK_ADDR_HOT)) return data;
  if (mask_read && ((m.mask_addr >> 7) & 1) != shadow) return data;
  if (!mask_read && (!shadow_field(addr) || (!next->idx) != shadow)) return data;
  if (holding && r >= n + 1) return data;

  /* The release copy and the writes carried out under r that are stored by n */
  mel_bank bank = holding ? m.bank[m.cur_idx] : gap.base;
  int src = (m.mask_addr >> 8) & 0x7F;
  int word = m.mask_addr & 0xF;
  int offset_read = (m.mask_addr & MASK_ADDR_OFFSET) != 0;
  int mask_word = holding ? m.mask[m.cur_idx][src][word] : gap.base_mask[src][word];
  if (offset_read && src < 64)
    mask_word = (holding ? m.offset[m.cur_idx][src][word] : gap.base_offset[src][word]) & 0xFF;
  for (int i = 0; i < gap.num_writes; i++) {
    int state = gap.writes[i].state;
    if (gap.writes[i].n + 1 > n) continue;
    if (state != WRITE_CARRIED && !(state == WRITE_PENDING && r <= gap.writes[i].n - 1)) continue;
    if (gap.writes[i].addr == 0x09) {
      if ((gap.writes[i].mask_addr & 0x7F2F) == (m.mask_addr & 0x7F2F))
        mask_word = gap.writes[i].data & (offset_read ? 0xFF : 0xFFFF);
    } else {
      bank_write(&bank, field_of(gap.writes[i].addr), gap.writes[i].data);
    }
  }
  if (mask_read && offset_read) return src < 64 ? mask_word : 0;
  if (mask_read) return src < 64 || word < 2 ? mask_word : 0;
  return bank_field(&bank, field_of(addr));
}

/*
 * Replies that a read in the gap may give, one for each run of release ticks
 * from lo that gives the same word. The checker takes the one that arrives
 * and narrows the gap to its run.
 */
#define GAP_HIT_CUTS 64

static void gap_replies(mel_item *it, int64_t n, int addr, int data, const mel_epoch_view *next, uint64_t head) {
  int discards = addr == 0x0B && (m.mon_sel & 0x200) && gap_discard_index(m.mon_sel & 0x1F) && gap.num_hits;
  if (!gap.open || (gap.copied ? !gap_pending_writes() && !discards : !epoch_at(gap.old)->live)) return;
  int64_t cuts[8 + GAP_WRITES + GAP_HIT_CUTS];
  int num_cuts = 0;
  cuts[num_cuts++] = gap.lo;
  int64_t points[5] = {n, n + 1, n + 2, m.undecided.active ? m.undecided.request : -1, -1};
  for (int i = 0; i < 4; i++) cuts[num_cuts++] = points[i];
  for (int i = 0; i < gap.num_writes; i++)
    if (gap.writes[i].state == WRITE_PENDING) cuts[num_cuts++] = gap.writes[i].n;
  for (int i = 0; discards && i < gap.num_hits && i < GAP_HIT_CUTS; i++) cuts[num_cuts++] = gap.hits[i].tick + 1;
  for (int i = 1; i < num_cuts; i++)
    for (int j = i; j > 0 && cuts[j] < cuts[j - 1]; j--) {
      int64_t t = cuts[j];
      cuts[j] = cuts[j - 1];
      cuts[j - 1] = t;
    }
  it->num_replies = 0;
  for (int i = 0; i < num_cuts; i++) {
    int64_t r = cuts[i];
    if (r < gap.lo || r > gap.hi || (i > 0 && r == cuts[i - 1])) continue;
    uint64_t word = head | (uint64_t)gap_reply(n, addr, r, data, next);
    if (it->num_replies > 0 && it->reply_word[it->num_replies - 1] == word) continue;
    if (it->num_replies >= MEL_GAP_REPLIES) break;
    it->reply_from[it->num_replies] = r;
    it->reply_word[it->num_replies] = word;
    it->num_replies++;
  }
  if (it->num_replies == 1) it->num_replies = 0;
  if (it->num_replies > 1) it->reg_word = it->reply_word[0];
}

static int hot_read(int src, int word);

static void reg_read(int64_t n, int addr, int64_t line_tick) {
  int data = 0;
  int invalid = 0;
  mel_epoch_view next = epoch_next_tick(n);
  if (!reg_mapped(addr)) {
    invalid = 1;
  } else if (addr == 0x00) {
    data = 0x4D52;
  } else if (addr == 0x01) {
    data = 1 | (next.idx << 1) | (m.lock << 2) | (next.old_live << 3) | (next.num << 8);
  } else if (addr == 0x02) {
    data = m.comp_gamma;
  } else if (addr == 0x03) {
    data = m.comp_focal;
  } else if (addr == 0x04) {
    data = m.svc_interval;
  } else if (addr == 0x05) {
    data = m.svc_max_defer;
  } else if (addr == 0x06) {
    data = m.l2_hold;
  } else if (addr == 0x07) {
    data = m.hot_limit;
  } else if (addr == 0x08) {
    data = m.mask_addr;
  } else if (addr == 0x09) {
    int src = (m.mask_addr >> 8) & 0x7F;
    int word = m.mask_addr & 0xF;
    int offset_read = (m.mask_addr & MASK_ADDR_OFFSET) != 0;
    if (!src_present(src) || ((m.mask_addr & MASK_ADDR_HOT) && offset_read))
      invalid = 1;
    else if (offset_read)
      data = src < 64 ? m.offset[(m.mask_addr >> 7) & 1][src][word] & 0xFF : 0;
    else if (m.mask_addr & MASK_ADDR_HOT)
      data = src < 64 ? hot_read(src, word) : 0;
    else if (src < 64 || word < 2)
      data = m.mask[(m.mask_addr >> 7) & 1][src][word];
  } else if (addr == 0x0A) {
    data = m.mon_sel;
  } else if (addr == 0x0B) {
    m.mon_snapshot = counter_value(m.mon_sel);
    data = (int)(m.mon_snapshot & 0xFFFF);
  } else if (addr == 0x0C) {
    data = (int)((m.mon_snapshot >> 16) & 0xFF);
  } else if (addr == 0x0D) {
    data = m.hot_interval;
  } else if (shadow_field(addr)) {
    data = bank_field(&m.bank[!next.idx], field_of(addr));
  } else {
    data = bank_field(&m.bank[next.idx], field_of(addr));
  }
  int span = 0;
  int index = m.mon_sel & 0x1F;
  if (addr == 0x0B && (m.mon_sel & 0x200) && index >= 13 && index <= 15) reject_counted(index, n, &span);
  mel_item *it = new_item(ITEM_REG);
  uint64_t head = (0xAULL << 44) | ((uint64_t)addr << 32) | ((uint64_t)invalid << 16);
  it->reg_word = head | (uint64_t)(invalid ? 0 : data);
  it->reply_span = span;
  it->line_tick = line_tick;
  it->read_tick = n;
  it->final = 1;
  if (!invalid) gap_replies(it, n, addr, data, &next, head);
}

static void hot_restart(int64_t n, int addr, int data);
static void hot_clear_request(int64_t n, int src, int word, int bits);

static void reg_write(int64_t n, int addr, int data) {
  int src = (m.mask_addr >> 8) & 0x7F;

  /*
   * A hot clear is never refused, and only a present double column has hot
   * bits. With the offset bit set as well the write addresses nothing.
   */
  if (addr == 0x09 && (m.mask_addr & MASK_ADDR_HOT)) {
    if (!(m.mask_addr & MASK_ADDR_OFFSET) && src < 64 && src_present(src))
      hot_clear_request(n, src, m.mask_addr & 0xF, data & 0xFFFF);
    return;
  }
  if (addr == 0x07 || addr == 0x0D) hot_restart(n, addr, data);
  int epoch_field = shadow_field(addr) || addr == 0x09;
  int writable = (addr >= 0x02 && addr <= 0x0A) || addr == 0x0D || shadow_field(addr);
  if (writable && epoch_field && m.lock && gap_applies(m.epoch_of_idx[!m.cur_idx]) && gap_held(n) < 0) {
    gap_write(n, addr, data, WRITE_PENDING);
    return;
  }
  if (!writable || (epoch_field && m.lock)) {
    mel_exp.global_count[11]++;
    return;
  }
  if (epoch_field && gap.open && gap.copied) gap_write(n, addr, data, WRITE_CARRIED);
  schedule(n + 1, ACT_WRITE_APPLY, addr, data, 0, 0);
}

static void reg_write_apply(int addr, int data) {
  switch (addr) {
    case 0x02: m.comp_gamma = data & 0x3FF; break;
    case 0x03: m.comp_focal = data & 0x3FF; break;
    case 0x04: m.svc_interval = data & 0xFFFF; break;
    case 0x05: m.svc_max_defer = data & 0xFFFF; break;
    case 0x06: m.l2_hold = data & L2_HOLD_MASK; break;
    case 0x07: m.hot_limit = data & HOT_LIMIT_MASK; break;
    case 0x0D: m.hot_interval = (data & 0xFFFF) > HOT_INTERVAL_MAX ? HOT_INTERVAL_MAX : data & 0xFFFF; break;
    case 0x08: m.mask_addr = data & MASK_ADDR_BITS; break;
    case 0x0A: m.mon_sel = data & 0x3FF; break;
    case 0x09: {
      int src = (m.mask_addr >> 8) & 0x7F;
      int word = m.mask_addr & 0xF;
      if (m.mask_addr & MASK_ADDR_OFFSET) {
        if (src < 64 && src_present(src)) m.offset[!m.cur_idx][src][word] = (int8_t)(data & 0xFF);
      } else if (src_present(src) && (src < 64 || word < 2)) {
        m.mask[!m.cur_idx][src][word] = (uint16_t)data;
      }
      break;
    }
    default: {
      bank_write(&m.bank[!m.cur_idx], field_of(addr), data);
      break;
    }
  }
}

/* Epochs */

/*
 * Earliest release of an old epoch from its own bank. Slots that still claim
 * it hold the release further, which step() checks every tick, because a
 * VALIDATE placed after the switch can claim old-epoch hits at short latency.
 */
/*
 * The arrival bound stays in raw time, and the horizon bound is taken from
 * the last corrected time X - 1 + m. A triggerless epoch has no bound of its
 * own past that, because its last slice holds the release as a slot.
 */
static int64_t release_bound(int id, int64_t first_new) {
  mel_epoch *e = epoch_at(id);
  int margin = margin_of(id);
  int64_t arrive = first_new - 1 + e->cfg.dfe + MEL_M_IN + 1;
  int64_t horizon = first_new + margin + 1 + RELEASE_LAG;
  int span = e->cfg.latency + e->cfg.window;
  if (e->cfg.mode == MODE_VALIDATED)
    horizon = first_new + margin + HORIZON_MARGIN + HORIZON_COMP + span + 1 + RELEASE_LAG;
  else if (e->cfg.mode == MODE_SELF)
    horizon = first_new + margin + 8 + span + 1 + RELEASE_LAG;
  return arrive > horizon ? arrive : horizon;
}

/* Last tick of the last slice of an ended triggerless epoch, and the tick at which that slice is complete */
static int64_t last_slice_end(int id) {
  mel_epoch *e = epoch_at(id);
  return e->end_tick - 1 + margin_of(id);
}

static int64_t last_slice_ready(int id) {
  return last_slice_end(id) + epoch_at(id)->cfg.dfe + MEL_M_IN + margin_of(id);
}

/* An ended triggerless epoch whose last slice has not been placed yet */
static int slices_pending(int id) {
  mel_epoch *e = epoch_at(id);
  if (e->cfg.mode != MODE_TRIGGERLESS || e->end_tick == NEVER) return 0;
  if (e->next_slice <= last_slice_end(id)) return 1;
  for (int i = 0; i < m.num_requests; i++)
    if (m.requests[i].kind == KIND_SLICE && m.requests[i].epoch == id) return 1;
  return 0;
}

/* A window of the epoch that starts at or before its last corrected time holds the old horizon */
static int holds_epoch(const mel_item *it, int id) {
  const mel_epoch *e = epoch_at(id);
  for (int c = 0; c < it->num_claims; c++)
    if (it->claim[c].epoch == id && it->claim[c].start < e->end_tick + margin_of(id)) return 1;
  return 0;
}

/*
 * A slot keeps the old epoch in the horizon until its nonempty bits are back,
 * which lies between completeness and the trailer leaving the lanes, and the
 * ports do not show when. We hold the release until the checker has the
 * slot's event, so under an output backlog the model refuses what the chip
 * surely refuses. A request in between is decided as refused.
 */
/* A rejected slot has no trailer and holds the gap until the last of its own run words */
static int slot_left(int index) {
  const mel_item *it = &mel_exp.items[index];
  if (!it->received) return 0;
  if (it->shown != SHOWN_REJECTED) return 1;
  for (int i = index + 1; i < mel_exp.num_items; i++) {
    const mel_item *next = &mel_exp.items[i];
    if (next->type == ITEM_REG) continue;
    if (next->type != ITEM_RUN || !next->joined) return 1;
    if (!next->received) return 0;
  }
  return 1;
}

static int claims_pending(int id) {
  if (slices_pending(id)) return 1;
  int first = mel_check_last_event_item();
  for (int i = first > 0 ? first : 0; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type == ITEM_EVENT && !slot_left(i) && holds_epoch(it, id)) return 1;
  }
  return 0;
}

/* The epoch's own bounds allow its release by this tick, and no slot still claims it */
static int release_due(int id, int64_t tick) {
  mel_epoch *e = epoch_at(id);
  return e && e->live && e->release_earliest <= tick && !claims_pending(id);
}

static int64_t claim_ready(const mel_claim *claim);
static int64_t claim_release_earliest(const mel_claim *claim);
static int maybe_refused(const mel_item *it);

/*
 * Earliest tick at which a slot can be complete. A claim of another
 * released epoch counts up to its drop. The old epoch's claims count in
 * full, because the release comes only after the holding slot, and so
 * every older slot, has been broadcast.
 */
static int64_t order_ready(const mel_item *it, int old) {
  if (it->final) return it->ready_tick;
  int64_t ready = it->hold_end > it->placed_tick ? it->hold_end : 0;
  for (int c = 0; c < it->num_claims; c++) {
    int64_t claim = claim_ready(&it->claim[c]);
    int64_t released = it->claim[c].epoch == old ? NEVER : claim_release_earliest(&it->claim[c]);
    if (released != NEVER && released + 4 < claim) claim = released + 4;
    if (claim > ready) ready = claim;
  }
  return ready;
}

/*
 * Gap of the old epoch. While a slot that claims an old window before X is
 * still on its way out, the record is open. Slots are broadcast in slot
 * order, so its lower bound follows the own bounds and, for every such
 * slot, the latest completeness of it and of each older slot that surely
 * holds a place in the table. A slot rejected before it was complete is
 * skipped and counts from the tick after its REJECT, as its ready_tick
 * already says. An old triggerless epoch whose last slice is not placed
 * yet also waits for that slice and every slot ahead of it.
 * A request whose threshold lies at or below lo finds the old epoch held,
 * one above hi finds it released, and one in between has both outcomes.
 */
static int64_t gap_low(int old) {
  int64_t lo = epoch_at(old)->release_earliest;
  int first = mel_check_last_event_item();
  if (first < 0) first = 0;

  /* A slot shares the table with at most 15 older ones */
  int from = first;
  for (int older = 0; from > 0 && older < MEL_NUM_SLOTS - 1;)
    if (mel_exp.items[--from].own_slot) older++;

  int64_t order = lo;
  for (int i = from; i < mel_exp.num_items; i++) {
    const mel_item *it = &mel_exp.items[i];
    if (it->type != ITEM_EVENT) continue;
    int64_t ready = order_ready(it, old);
    if (i >= first && holds_epoch(it, old)) {
      int64_t bound = ready > order ? ready : order;
      if (bound > lo) lo = bound;
    }
    int placed = !maybe_refused(it) || it->shown == SHOWN_EVENT || it->shown == SHOWN_REJECTED;
    if (placed && ready > order) order = ready;
  }
  if (slices_pending(old)) {
    int64_t last = last_slice_ready(old);
    if (order > lo) lo = order;
    if (last > lo) lo = last;
  }
  return lo;
}

static void gap_track(int64_t tick) {
  int old = m.epoch_of_idx[!m.cur_idx];
  mel_epoch *e = epoch_at(old);
  if (!e || !e->live || e->release_earliest > tick + 4) return;
  if (gap.open && gap.old == old) {
    if (gap.copied) return;
  } else if (!claims_pending(old)) {
    return;
  }
  int64_t lo = gap_low(old);
  if (!gap.open || gap.old != old) {
    memset(&gap, 0, sizeof(gap));
    gap.open = 1;
    gap.old = old;
    gap.hi = NEVER;
  }
  if (lo > gap.lo) gap.lo = lo;
}

/* 1 when the old epoch is surely held in tick threshold (r >= threshold), 0 when surely released, -1 when either */
static int gap_held(int64_t threshold) {
  if (!gap.open) return 1;
  if (threshold <= gap.lo) return 1;
  if (threshold > gap.hi) return 0;
  return -1;
}

/* The gap applies to requests of the old epoch that the model still holds */
static int gap_applies(int id) { return gap.open && !gap.copied && id == gap.old && epoch_at(id)->live; }

static void mask_write(uint16_t masks[MEL_NUM_SRC][16], int mask_addr, int data) {
  int src = (mask_addr >> 8) & 0x7F;
  int word = mask_addr & 0xF;
  if (src_present(src) && (src < 64 || word < 2)) masks[src][word] = (uint16_t)data;
}

static void offset_write(int8_t offsets[MEL_NUM_DC_MAX][MEL_REGIONS], int mask_addr, int data) {
  int src = (mask_addr >> 8) & 0x7F;
  if (src < 64 && src_present(src)) offsets[src][mask_addr & 0xF] = (int8_t)(data & 0xFF);
}

/* The shadow from the release copy and every write carried out since, in order */
static void gap_rebuild(void) {
  if (!gap.copied) return;
  int idx = epoch_at(gap.old)->idx;
  m.bank[idx] = gap.base;
  memcpy(m.mask[idx], gap.base_mask, sizeof(gap.base_mask));
  memcpy(m.offset[idx], gap.base_offset, sizeof(gap.base_offset));
  for (int i = 0; i < gap.num_writes; i++) {
    if (gap.writes[i].state != WRITE_CARRIED) continue;
    if (gap.writes[i].addr == 0x09 && (gap.writes[i].mask_addr & MASK_ADDR_OFFSET))
      offset_write(m.offset[idx], gap.writes[i].mask_addr, gap.writes[i].data);
    else if (gap.writes[i].addr == 0x09)
      mask_write(m.mask[idx], gap.writes[i].mask_addr, gap.writes[i].data);
    else
      bank_write(&m.bank[idx], field_of(gap.writes[i].addr), gap.writes[i].data);
  }
}

static void release_epoch(int id, int64_t tick);

/* Outcomes that the bounds now fix, and the model's own release once the block has surely released */
static void gap_resolve(int64_t tick) {
  if (!gap.open) return;
  int changed = 0;
  for (int i = 0; i < gap.num_writes; i++) {
    if (gap.writes[i].state != WRITE_PENDING) continue;
    int held = gap_held(gap.writes[i].n);
    if (held < 0) continue;
    gap.writes[i].state = held ? WRITE_REFUSED : WRITE_CARRIED;
    if (held) mel_exp.global_count[11]++;
    changed = 1;
  }
  if (m.undecided.active && m.undecided.old == gap.old && m.undecided.outcome == OUTCOME_UNSEEN) {
    int held = gap_held(m.undecided.request);
    if (held >= 0) m.undecided.outcome = held ? OUTCOME_REFUSED : OUTCOME_ACCEPTED;
  }
  int kept = 0;
  for (int i = 0; i < gap.num_hits; i++) {
    int held = gap_held(gap.hits[i].tick + 1);
    if (held < 0) {
      gap.hits[kept++] = gap.hits[i];
    } else if (!held) {
      mel_exp.global_count[gap.hits[i].counter]--;
      mel_exp.global_count[5]++;
    }
  }
  gap.num_hits = kept;
  mel_epoch *e = epoch_at(gap.old);
  if (!gap.copied && e->live && gap.hi < tick) {
    release_epoch(gap.old, tick);
    if (!m.undecided.active) m.lock = 0;
  }
  if (changed) gap_rebuild();
}

void mel_model_gap_narrow(int64_t lo, int64_t hi) {
  if (!gap.open) return;
  if (lo > gap.seen_lo) gap.seen_lo = lo;
  if (lo > gap.lo) gap.lo = lo;
  if (hi < gap.hi) gap.hi = hi;
  if (gap.hi < gap.lo) gap.hi = gap.lo;
  gap_resolve(mel_exp.now);
}

/* Writes that wait for the ports when a new epoch takes the shadow are taken as carried out */
static void gap_bind(void) {
  if (!gap.open || !gap.copied) return;
  for (int i = 0; i < gap.num_writes; i++)
    if (gap.writes[i].state == WRITE_PENDING) {
      if (gap.writes[i].n - 1 < gap.hi) gap.hi = gap.writes[i].n - 1;
      mel_exp.gap_bound_unseen++;
    }
  gap_resolve(mel_exp.now);
  gap.copied = 0;
  gap.num_writes = 0;
}

static int gap_pending_writes(void);

/* A write carried out once nothing waits any more is simply stored, since no rebuild can follow */
static void gap_write(int64_t n, int addr, int data, int state) {
  if (state == WRITE_CARRIED && !gap_pending_writes()) return;
  if (gap.num_writes >= GAP_WRITES) abort();
  gap.writes[gap.num_writes].n = n;
  gap.writes[gap.num_writes].addr = addr;
  gap.writes[gap.num_writes].data = data;
  gap.writes[gap.num_writes].mask_addr = m.mask_addr;
  gap.writes[gap.num_writes].state = state;
  gap.num_writes++;
}

long long mel_model_counter_behind(int index) {
  int global = index - 4 * MEL_NUM_SRC;
  long long count = 0;
  if (index >= 0 && index < 4 * MEL_NUM_SRC && index % 4 == 3) return mel_exp.open_truncated[index / 4];
  if (global == 3 || global == 4 || global == MEL_HOT_DISCARDS)
    for (int i = 0; i < gap.num_hits; i++) count += gap.hits[i].counter == global;
  if (global == 0)
    for (int i = 0; i < mel_exp.num_items; i++)
      count += mel_exp.items[i].type == ITEM_EVENT && mel_exp.items[i].gap_placed > 0 && !mel_exp.items[i].received;
  return count;
}

static void start_epoch(int64_t tick, int ts_reset) {
  gap_bind();
  int old = cur_epoch();
  int idx = !m.cur_idx;
  mel_epoch *o = epoch_at(old);
  int64_t base = ts_reset ? tick : o->base;
  int id = new_epoch(idx, tick, base, o->num + 1);
  m.cur_idx = idx;
  o = epoch_at(old);
  o->end_tick = tick;
  o->release_earliest = release_bound(old, tick);
  (void)id;
}

/*
 * The release drops every claim of the released epoch from tick r + 4, so
 * the slot no longer waits for that window and never matches a hit of a
 * later epoch on the same index. Inside a gap r is only known to lie in
 * [lo, hi]. We drop the claim from lo + 4, because the event is the same
 * whenever it goes, and the checker takes hi + 4 as the latest completion.
 */
static int64_t claim_release_earliest(const mel_claim *claim) {
  const mel_epoch *e = epoch_at(claim->epoch);
  if (gap.open && gap.old == claim->epoch) return gap.lo;
  return e->live ? NEVER : e->release_tick;
}

static int64_t claim_release_latest(const mel_claim *claim) {
  const mel_epoch *e = epoch_at(claim->epoch);
  if (gap.open && gap.old == claim->epoch) return gap.hi;
  return e->live ? NEVER : e->release_tick;
}

static int64_t claim_ready(const mel_claim *claim) {
  return claim->start + claim->width + epoch_at(claim->epoch)->cfg.dfe + MEL_M_IN + margin_of(claim->epoch);
}

static int claim_dropped(const mel_claim *claim, int64_t tick) {
  int64_t released = claim_release_earliest(claim);
  return released != NEVER && tick >= released + 4;
}

static int slot_complete(const mel_item *it, int64_t tick) {
  if (tick < it->hold_end) return 0;
  for (int c = 0; c < it->num_claims; c++)
    if (!claim_dropped(&it->claim[c], tick) && tick < claim_ready(&it->claim[c])) return 0;
  return 1;
}

int64_t mel_model_ready_latest(const mel_item *it) {
  if (it->type != ITEM_EVENT || !it->final) return it->ready_tick;
  int64_t latest = it->ready_tick;
  for (int c = 0; c < it->num_claims; c++) {
    int64_t ready = claim_ready(&it->claim[c]);
    int64_t released = claim_release_latest(&it->claim[c]);
    if (released != NEVER && released + 4 < ready) ready = released + 4;
    if (ready > latest) latest = ready;
  }
  if (it->hold_end > it->placed_tick && it->hold_end > latest) latest = it->hold_end;
  return it->reject_ready < latest ? it->reject_ready : latest;
}

static void release_epoch(int id, int64_t tick) {
  mel_epoch *e = epoch_at(id);
  e->live = 0;
  e->release_tick = tick;
  m.bank[e->idx] = m.bank[m.cur_idx];
  memcpy(m.mask[e->idx], m.mask[m.cur_idx], sizeof(m.mask[0]));
  memcpy(m.offset[e->idx], m.offset[m.cur_idx], sizeof(m.offset[0]));
  if (gap.open && gap.old == id) {
    gap.copied = 1;
    gap.base = m.bank[m.cur_idx];
    memcpy(gap.base_mask, m.mask[m.cur_idx], sizeof(gap.base_mask));
    memcpy(gap.base_offset, m.offset[m.cur_idx], sizeof(gap.base_offset));
    if (tick - 1 < gap.hi) gap.hi = tick - 1;
    if (gap.hi < gap.lo) gap.hi = gap.lo;
    gap_rebuild();
  }
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    mel_entries *list = &m.entries[s];
    for (int i = 0; i < list->num; i++) {
      mel_entry *en = &list->list[i];
      if (en->epoch != id || en->claimed || en->expired) continue;
      en->expired = 1;
      m.src_count[s][2]++;
    }
    for (int r = 0; r < RECORDS_PER_SOURCE; r++)
      if (m.records[s][r].used && m.records[s][r].epoch == id) m.records[s][r].used = 0;
  }
}

/* Hits */
static int64_t hold_until(int id, int64_t tx) {
  mel_epoch *e = epoch_at(id);
  int span = e->cfg.latency + e->cfg.window;
  switch (e->cfg.mode) {
    case MODE_VALIDATED: return tx + span + HORIZON_COMP + HORIZON_MARGIN;
    case MODE_SELF: return tx + span + 8;
    case MODE_TRIGGERLESS: return tx + e->cfg.slice_len + e->cfg.dfe + MEL_M_IN + mel_model_margin(e);
    default: return -1;
  }
}

/* A VALIDATE slot that waits for its hold end keeps its windows in the horizon past the bound of future validations */
static int held_by_hold(int id, int64_t tx) {
  for (int i = m.first_open_item; i < mel_exp.num_items; i++) {
    const mel_item *it = &mel_exp.items[i];
    if (it->type != ITEM_EVENT || it->final || it->hold_end <= it->placed_tick) continue;
    for (int c = 0; c < it->num_claims; c++)
      if (it->claim[c].epoch == id && it->claim[c].start <= tx) return 1;
  }
  return 0;
}

static int certain_occupancy(int src, int64_t tick) {
  int count = 0;
  mel_entries *list = &m.entries[src];
  for (int i = 0; i < list->num; i++) {
    const mel_entry *en = &list->list[i];
    if (!live_at(en->epoch, tick)) continue;
    if (en->hold >= tick || (!en->expired && held_by_hold(en->epoch, en->tx))) count++;
  }
  return count;
}

static void push_entry(mel_entries *list, const mel_entry *en) {
  list->list = mel_model_grow(list->list, &list->cap, list->num + 1, sizeof(mel_entry));
  list->list[list->num++] = *en;
}

/* Two records per epoch. A third drop merges into the newer record, never across epochs. */
static void record_drop(int src, int id, int64_t tx) {
  mel_record *older = NULL;
  mel_record *newer = NULL;
  mel_record *free_record = NULL;
  for (int i = 0; i < RECORDS_PER_SOURCE; i++) {
    mel_record *r = &m.records[src][i];
    if (!r->used) {
      if (!free_record) free_record = r;
      continue;
    }
    if (r->epoch != id) continue;
    if (!older) {
      older = r;
    } else if (r->used > older->used) {
      newer = r;
    } else {
      newer = older;
      older = r;
    }
  }
  if (older && newer) {
    if (tx < newer->first) newer->first = tx;
    if (tx > newer->last) newer->last = tx;
    newer->count++;
    return;
  }
  if (!free_record) abort();
  static int age;
  free_record->used = ++age;
  free_record->epoch = id;
  free_record->first = tx;
  free_record->last = tx;
  free_record->count = 1;
}

static void drop_hit(int src, const mel_entry *hit, int64_t tick) {
  mel_entry en = *hit;
  en.acc = tick;
  push_entry(&m.drops[src], &en);
  record_drop(src, hit->epoch, hit->tx);
  m.src_count[src][1]++;
}

static void store_entry(int src, mel_entry *en, int depth, int64_t tick) {
  en->hold = hold_until(en->epoch, en->tx);
  if (certain_occupancy(src, tick) >= depth) {
    drop_hit(src, en, tick);
    return;
  }
  push_entry(&m.entries[src], en);
  m.src_count[src][0]++;
}

static void close_clusters(int group, int64_t tick) {
  mel_cluster *table = m.clusters[group];
  int n = m.num_clusters[group];
  mel_cluster ready[MEL_CLUSTER_TABLE];
  int num_ready = 0;
  for (int i = 0; i < n;) {
    if (table[i].close_tick <= tick) {
      ready[num_ready++] = table[i];
      table[i] = table[--n];
    } else {
      i++;
    }
  }
  m.num_clusters[group] = n;
  for (int i = 1; i < num_ready; i++)
    for (int j = i; j > 0 && (ready[j].close_tick < ready[j - 1].close_tick ||
                              (ready[j].close_tick == ready[j - 1].close_tick &&
                               ready[j].first < ready[j - 1].first));
         j--) {
      mel_cluster t = ready[j];
      ready[j] = ready[j - 1];
      ready[j - 1] = t;
    }
  for (int i = 0; i < num_ready; i++) {
    mel_entry en;
    memset(&en, 0, sizeof(en));
    en.acc = tick;
    en.tx = ready[i].tx;
    en.addr = ready[i].first;
    en.last = ready[i].last;
    en.tot = ready[i].tot;
    en.epoch = ready[i].epoch;
    store_entry(64 + group, &en, MEL_SG_DEPTH, tick);
  }
}

static void strip_arrive(int group, int strip, int id, int64_t tx, int tot, int64_t tick) {
  mel_cluster *table = m.clusters[group];
  int n = m.num_clusters[group];
  int hit[2];
  int num_hit = 0;
  for (int i = 0; i < n; i++)
    if (table[i].epoch == id && table[i].tx == tx && strip >= table[i].first - 1 &&
        strip <= table[i].last + 1 && num_hit < 2)
      hit[num_hit++] = i;
  if (num_hit == 0) {
    if (n >= MEL_CLUSTER_TABLE) {
      mel_entry lost;
      memset(&lost, 0, sizeof(lost));
      lost.tx = tx;
      lost.epoch = id;
      lost.addr = strip;
      lost.last = strip;
      lost.tot = tot;
      drop_hit(64 + group, &lost, tick);
      return;
    }
    mel_cluster *c = &table[n];
    c->epoch = id;
    c->tx = tx;
    c->first = strip;
    c->last = strip;
    c->tot = tot;
    c->close_tick = tx + epoch_at(id)->cfg.dfe + MEL_CLUSTER_CLOSE;
    m.num_clusters[group] = n + 1;
    return;
  }
  mel_cluster *c = &table[hit[0]];
  if (strip < c->first) c->first = strip;
  if (strip > c->last) c->last = strip;
  if (tot > c->tot) c->tot = tot;
  if (num_hit == 2) {
    mel_cluster *d = &table[hit[1]];
    if (d->first < c->first) c->first = d->first;
    if (d->last > c->last) c->last = d->last;
    if (d->tot > c->tot) c->tot = d->tot;
    *d = table[n - 1];
    m.num_clusters[group] = n - 1;
  }
}

/* Hot pixels */
static int hot_run_at(int64_t tick) {
  int run = m.num_hot_runs - 1;
  while (run > 0 && m.hot_runs[run].start > tick) run--;
  return run;
}

/* A clear of the pixel that has reached the unit but not yet landed */
static int hot_clear_pending(int src, int addr, int64_t *request) {
  for (int i = 0; i < m.num_actions; i++) {
    const mel_action *act = &m.actions[i];
    if (act->what != ACT_HOT_CLEAR || act->a != src || act->b != addr >> 4 || !((act->c >> (addr & 15)) & 1)) continue;
    if (request) *request = act->line_tick;
    return 1;
  }
  return 0;
}

static void hot_span_open(int src, int addr, int64_t first) {
  m.hot_spans = mel_model_grow(m.hot_spans, &m.cap_hot_spans, m.num_hot_spans + 1, sizeof(*m.hot_spans));
  m.hot_spans[m.num_hot_spans].src = src;
  m.hot_spans[m.num_hot_spans].addr = addr;
  m.hot_spans[m.num_hot_spans].first = first;
  m.hot_spans[m.num_hot_spans].end = NEVER;
  m.num_hot_spans++;
}

static void hot_span_close(int src, int addr, int64_t end) {
  for (int i = m.num_hot_spans - 1; i >= 0; i--)
    if (m.hot_spans[i].src == src && m.hot_spans[i].addr == addr && m.hot_spans[i].end == NEVER) {
      m.hot_spans[i].end = end;
      return;
    }
}

/*
 * A hit that passed every check counts in the interval of its acceptance
 * tick. A clear that reached the unit in n takes the count updates of hits
 * accepted in n and n + 1, but a set they make stays.
 */
static void hot_count(int64_t tick, int src, int addr) {
  int run = hot_run_at(tick);
  int limit = m.hot_runs[run].limit;
  if (!limit) return;
  int64_t start = m.hot_runs[run].start;
  int64_t period = m.hot_runs[run].period;
  int64_t key = start + (tick - start) / period * period;
  int64_t next = key + period;
  if (run + 1 < m.num_hot_runs && m.hot_runs[run + 1].start < next) next = m.hot_runs[run + 1].start;
  if (next - tick <= 2) m.hot_cases |= HOT_CASE_BEFORE_CLEAR;
  if (tick == key) m.hot_cases |= HOT_CASE_CLEAR_CYCLE;
  int before = m.hot_key[src][addr] == key ? m.hot_count[src][addr] : 0;
  if (before + 1 > limit && !m.hot[src][addr]) {
    m.hot_cases |= HOT_CASE_SET;
    m.hot[src][addr] = 1;
    m.hot_since[src][addr] = tick;
    mel_exp.global_count[MEL_HOT_SETS]++;
    hot_span_open(src, addr, tick + 1);
  }
  if (hot_clear_pending(src, addr, NULL)) return;
  m.hot_count[src][addr] = (uint8_t)(before + 1 > HOT_COUNT_MAX ? HOT_COUNT_MAX : before + 1);
  m.hot_key[src][addr] = key;
}

/* Every write of HOT_LIMIT or HOT_INTERVAL starts a new run in n + 3 with the values it leaves */
static void hot_restart(int64_t n, int addr, int data) {
  int limit = addr == 0x07 ? data & HOT_LIMIT_MASK : m.hot_limit;
  int interval = m.hot_interval;
  if (addr == 0x0D) interval = (data & 0xFFFF) > HOT_INTERVAL_MAX ? HOT_INTERVAL_MAX : data & 0xFFFF;
  if (m.num_hot_runs == HOT_RUNS) {
    memmove(&m.hot_runs[0], &m.hot_runs[1], sizeof(m.hot_runs[0]) * (HOT_RUNS - 1));
    m.num_hot_runs--;
  }
  m.hot_runs[m.num_hot_runs].start = n + HOT_RESTART_DELAY;
  m.hot_runs[m.num_hot_runs].period = (int64_t)1 << (HOT_INTERVAL_BASE + interval);
  m.hot_runs[m.num_hot_runs].limit = limit;
  m.num_hot_runs++;
}

static void hot_clear_request(int64_t n, int src, int word, int bits) {
  if (bits) schedule(n + HOT_CLEAR_DELAY, ACT_HOT_CLEAR, src, word, bits, n);
}

/* The clear lands before the hits of n + 2, and a set by a hit of n or later survives it */
static void hot_clear_apply(const mel_action *act) {
  for (int b = 0; b < 16; b++) {
    if (!((act->c >> b) & 1)) continue;
    int addr = 16 * act->b + b;
    m.hot_count[act->a][addr] = 0;
    if (m.hot[act->a][addr] && m.hot_since[act->a][addr] >= act->line_tick) m.hot_cases |= HOT_CASE_SET_WINS;
    if (m.hot[act->a][addr] && m.hot_since[act->a][addr] < act->line_tick) {
      m.hot[act->a][addr] = 0;
      hot_span_close(act->a, addr, act->tick);
    }
  }
}

/* A read sees every set of hits accepted before it and every clear of an earlier command */
static int hot_read(int src, int word) {
  int bits = 0;
  for (int b = 0; b < 16; b++) {
    int addr = 16 * word + b;
    int64_t request = 0;
    if (!m.hot[src][addr]) continue;
    if (hot_clear_pending(src, addr, &request) && m.hot_since[src][addr] < request) continue;
    bits |= 1 << b;
  }
  return bits;
}

int mel_model_hot_cases(void) { return m.hot_cases; }

int mel_model_hot_word(int src, int word) {
  if (src < 0 || src >= MEL_NUM_DC_MAX || !src_present(src) || word < 0 || word > 15) return 0;
  int bits = 0;
  for (int b = 0; b < 16; b++) bits |= m.hot[src][16 * word + b] << b;
  return bits;
}

int64_t mel_model_hot_since(int src, int addr) {
  if (src < 0 || src >= MEL_NUM_DC_MAX || addr < 0 || addr > 255 || !m.hot[src][addr]) return -1;
  return m.hot_since[src][addr];
}

int mel_model_hot_covers(int src, int addr, int64_t first, int64_t last) {
  for (int i = 0; i < m.num_hot_spans; i++)
    if (m.hot_spans[i].src == src && m.hot_spans[i].addr == addr && m.hot_spans[i].first <= first &&
        last < m.hot_spans[i].end)
      return 1;
  return 0;
}

int mel_model_source_at(int position) {
  if (position < 0 || position >= m.num_dc + m.num_sg) return -1;
  return position < m.num_dc ? position : 64 + position - m.num_dc;
}

/*
 * {T_cx, F_c} = {T_x, F} - sext(O) on the tick count, which never wraps, so
 * a correction past the acceptance tick stays a small step forward
 */
static int64_t corrected_time(const mel_epoch *e, int src, int bit, int64_t tx, int *fine) {
  if (!e->cfg.fine_en) return tx;
  int64_t sixteenths = tx * 16 + *fine - e->offset[src][bit >> 4];
  int64_t ticks = sixteenths / 16 - (sixteenths % 16 < 0);
  *fine = (int)(sixteenths - ticks * 16);
  return ticks;
}

static void hit_arrive(int64_t tick, int src, int addr, int epoch_idx, int t, int tot, int fine) {
  if (src < 0 || src >= MEL_NUM_SRC || !src_present(src)) return;
  int id = m.epoch_of_idx[epoch_idx & 1];
  int in_gap = live_at(id, tick) && gap_applies(id) ? gap_held(tick + 1) : 1;
  if (!live_at(id, tick) || !in_gap) {
    mel_exp.global_count[5]++;
    return;
  }
  mel_epoch *e = epoch_at(id);
  int bit = src < 64 ? addr & 0xFF : addr & 0x1F;
  int age = (ts_of(id, tick) - t) & TS_MASK;
  int masked = (e->mask[src][bit >> 4] >> (bit & 15)) & 1;
  int hot = src < 64 && m.hot[src][bit];
  int refused = masked ? 4 : hot ? MEL_HOT_DISCARDS : age > e->cfg.dfe ? 3 : 0;
  if (refused == MEL_HOT_DISCARDS) m.hot_cases |= HOT_CASE_DISCARD | ((epoch_idx & 1) != m.cur_idx ? HOT_CASE_OLD_DISCARD : 0);
  if (refused) {
    mel_exp.global_count[refused]++;
    if (in_gap < 0 && gap.num_hits < GAP_HITS) {
      gap.hits[gap.num_hits].tick = tick;
      gap.hits[gap.num_hits].counter = refused;
      gap.num_hits++;
    }
    return;
  }
  int64_t tx = tick - age;
  if (src < 64) hot_count(tick, src, bit);
  if (src < 64) {
    mel_entry en;
    memset(&en, 0, sizeof(en));
    en.acc = tick;
    en.fine = fine & 0xF;
    en.tx = corrected_time(e, src, bit, tx, &en.fine);
    en.addr = addr & 0xFF;
    en.tot = tot & 0xFF;
    en.epoch = id;
    store_entry(src, &en, MEL_DC_DEPTH, tick);
  } else {
    strip_arrive(src - 64, addr & 0x1F, id, tx, tot & 0xFF, tick);
  }
}

static void prune(int64_t tick) {
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    mel_entries *lists[2] = {&m.entries[s], &m.drops[s]};
    for (int l = 0; l < 2; l++) {
      mel_entries *list = lists[l];
      int k = 0;
      for (int i = 0; i < list->num; i++) {
        mel_entry *en = &list->list[i];
        if (en->tx + STALE_TICKS < tick) {
          if (l == 0 && !en->claimed && !en->expired && live_at(en->epoch, tick)) m.src_count[s][2]++;
          continue;
        }
        list->list[k++] = *en;
      }
      list->num = k;
    }
    m.expiry_cursor[s] = 0;
  }
}

/*
 * Expiry. An unclaimed hit is counted on the first tick at which the
 * horizon of its epoch has passed it: its hold time (the bound for future
 * validations) is over and no slot that is not yet final claims a window of
 * that epoch starting at or before it. The chip counts the same hit on that
 * tick or later, after its scan and the monitor pipeline.
 */
static int horizon_held(int id, int64_t tx) {
  for (int i = m.first_open_item; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type != ITEM_EVENT || it->final) continue;
    for (int c = 0; c < it->num_claims; c++)
      if (it->claim[c].epoch == id && it->claim[c].start <= tx) return 1;
  }
  return 0;
}

static void expire_entries(int64_t tick) {
  while (m.first_open_item < mel_exp.num_items &&
         (mel_exp.items[m.first_open_item].type != ITEM_EVENT || mel_exp.items[m.first_open_item].final))
    m.first_open_item++;
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    mel_entries *list = &m.entries[s];
    int *cursor = &m.expiry_cursor[s];
    while (*cursor < list->num && (list->list[*cursor].claimed || list->list[*cursor].expired)) (*cursor)++;
    for (int i = *cursor; i < list->num; i++) {
      mel_entry *en = &list->list[i];
      if (en->claimed || en->expired || en->hold >= tick || !live_at(en->epoch, tick)) continue;
      if (horizon_held(en->epoch, en->tx)) continue;
      en->expired = 1;
      m.src_count[s][2]++;
    }
  }
}

/* Events */
static uint64_t hit_word(int src, const mel_entry *en) {
  int t = ts_of(en->epoch, en->tx);
  int idx = epoch_at(en->epoch)->idx;
  if (src < 64)
    return (0x2ULL << 44) | ((uint64_t)src << 37) | ((uint64_t)en->addr << 29) | ((uint64_t)idx << 28) |
           ((uint64_t)(en->fine & 0xF) << 24) | ((uint64_t)en->tot << 16) | (uint64_t)t;
  return (0x3ULL << 44) | ((uint64_t)src << 37) | ((uint64_t)en->addr << 32) | ((uint64_t)en->last << 27) |
         ((uint64_t)idx << 26) | ((uint64_t)en->tot << 16) | (uint64_t)t;
}

/* Claims are kept by epoch, never by index, and a dropped claim matches nothing */
static int in_claim(const mel_item *it, int id, int64_t tx, int64_t tick) {
  for (int c = 0; c < it->num_claims; c++) {
    const mel_claim *claim = &it->claim[c];
    if (claim->epoch == id && !claim_dropped(claim, tick) && tx >= claim->start && tx <= claim->start + claim->width)
      return 1;
  }
  return 0;
}

static void finalize_event(mel_item *it, int64_t tick) {
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    if (!src_present(s)) continue;
    mel_entries *list = &m.entries[s];
    for (int i = 0; i < list->num; i++) {
      mel_entry *en = &list->list[i];
      if (!in_claim(it, en->epoch, en->tx, tick)) continue;
      en->claimed = 1;
      it->hits = mel_model_grow(it->hits, &it->hit_cap, it->num_hits + 1, sizeof(mel_hit_word));
      it->hits[it->num_hits].src = s;
      it->hits[it->num_hits].word = hit_word(s, en);
      it->num_hits++;
    }
    /* Clusters leave in closing order, which is the order they were stored in */
    /* The overflow count lies between the drops inside the window and the records that overlap it */
    int lo = 0;
    int hi = 0;
    mel_entries *drops = &m.drops[s];
    for (int i = 0; i < drops->num; i++) {
      mel_entry *d = &drops->list[i];
      if (!in_claim(it, d->epoch, d->tx, tick)) continue;
      lo++;
      if (s < 64) {
        it->maybe = mel_model_grow(it->maybe, &it->maybe_cap, it->num_maybe + 1, sizeof(uint64_t));
        it->maybe[it->num_maybe++] = hit_word(s, d);
      }
    }
    for (int r = 0; r < RECORDS_PER_SOURCE; r++) {
      mel_record *rec = &m.records[s][r];
      if (!rec->used) continue;
      for (int c = 0; c < it->num_claims; c++) {
        mel_claim *cl = &it->claim[c];
        if (cl->epoch == rec->epoch && !claim_dropped(cl, tick) && rec->first <= cl->start + cl->width &&
            rec->last >= cl->start) {
          hi += rec->count;
          break;
        }
      }
    }
    if (hi < lo) hi = lo;
    it->overflow_lo[s] = lo > 0xFFFF ? 0xFFFF : lo;
    it->overflow_hi[s] = hi > 0xFFFF ? 0xFFFF : hi;
  }
  int sent = 0;
  for (int i = 0; i < it->num_hits; i++)
    if (sent++ >= MEL_HIT_CAP) m.src_count[it->hits[i].src][3]++;
  it->final = 1;
}

int mel_model_item_words(const mel_item *it, uint64_t *words, int max_words) {
  int n = 0;
  if (it->type == ITEM_REG) {
    if (max_words > 0) words[0] = it->reg_word;
    return 1;
  }
  if (it->type == ITEM_RUN) {
    if (max_words > 0)
      words[0] = (0x6ULL << 44) | ((uint64_t)it->kind << 42) | ((uint64_t)it->run_flags << 39) |
                 ((uint64_t)it->run_first << 16) | (uint64_t)(it->run_count > 0xFFFF ? 0xFFFF : it->run_count);
    return 1;
  }
#define PUT(w)                        \
  do {                                \
    if (n < max_words) words[n] = (w); \
    n++;                              \
  } while (0)
  PUT((0x1ULL << 44) | ((uint64_t)it->kind << 42) | ((uint64_t)it->vsrc << 41) | ((uint64_t)it->epoch_num << 32) |
      ((uint64_t)it->evt_num << 16) | (uint64_t)it->v_ts);
  int sent = 0;
  int truncated_any = 0;
  int overflow_any = 0;
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    int trunc = 0;
    for (int i = 0; i < it->num_hits; i++) {
      if (it->hits[i].src != s) continue;
      if (sent < MEL_HIT_CAP) {
        PUT(it->hits[i].word);
        sent++;
      } else {
        trunc++;
      }
    }
    int over = it->overflow_lo[s];
    if (over || trunc) {
      PUT((0x4ULL << 44) | ((uint64_t)s << 37) | ((uint64_t)over << 16) | (uint64_t)(trunc > 0xFFFF ? 0xFFFF : trunc));
      truncated_any |= trunc > 0;
      overflow_any |= over > 0;
    }
  }
  int matched = it->num_hits > 0xFFFF ? 0xFFFF : it->num_hits;
  PUT((0x5ULL << 44) | ((uint64_t)truncated_any << 43) | ((uint64_t)overflow_any << 42) | ((uint64_t)sent << 32) |
      ((uint64_t)it->evt_num << 16) | (uint64_t)matched);
#undef PUT
  return n;
}

/* Validation requests */
static void add_request(const mel_request *r) {
  m.requests = mel_model_grow(m.requests, &m.cap_requests, m.num_requests + 1, sizeof(mel_request));
  m.requests[m.num_requests] = *r;
  m.requests[m.num_requests].seq = m.seq++;
  m.num_requests++;
}

/*
 * Slot occupancy as far as the ports fix it. A slot is surely held until one
 * tick past its completeness, and behind any older slot that is held. It is
 * surely free once the checker has its last word. The builder cannot have
 * started a slot that is not yet complete or that waits behind an older one.
 */
typedef struct {
  int held;
  int possible;
  int youngest_waiting;
  int any;
} mel_slots;

static mel_slots slot_bounds(int64_t tick) {
  mel_slots b = {0, 0, 0, 0};
  int older_held = 0;
  int older_waiting = 0;
  for (int i = 0; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type == ITEM_REG || !it->own_slot) continue;
    int event = it->type == ITEM_EVENT;
    int waiting = older_waiting || (event && tick <= it->ready_tick);
    int held = older_held || (event && tick <= it->ready_tick + 1);
    if (held && event) b.held++;
    if (!it->received) {
      b.possible++;
      b.any = 1;
    }
    older_held |= held;
    older_waiting |= waiting;
    b.youngest_waiting = waiting;
  }
  return b;
}

/*
 * A slot sends its runs in kind order, whatever order they opened in. The
 * new run moves ahead of the joined runs of a later kind on the same slot.
 * Register replies in between keep their places, because the checker reads
 * them on a cursor of their own.
 */
static void order_runs(int index) {
  int at = index;
  for (int i = index - 1; i >= 0; i--) {
    mel_item *prev = &mel_exp.items[i];
    if (prev->type == ITEM_REG) continue;
    if (prev->type != ITEM_RUN || !prev->joined || prev->kind <= mel_exp.items[at].kind) break;
    mel_item moved = mel_exp.items[at];
    mel_exp.items[at] = *prev;
    *prev = moved;
    at = i;
  }
}

static void add_run(int kind, int flags, int first, int count, int64_t line_tick) {
  mel_slots b = slot_bounds(mel_exp.now);

  /* Join the run of this kind that the youngest slot already carries */
  if (b.any && b.youngest_waiting) {
    for (int i = mel_exp.num_items - 1; i >= 0; i--) {
      mel_item *prev = &mel_exp.items[i];
      if (prev->type == ITEM_REG) continue;
      if (prev->type != ITEM_RUN || !prev->joined) break;
      if (prev->kind != kind) continue;
      int modulus = kind == KIND_VALIDATE ? 64 : 65536;
      if ((prev->run_first + prev->run_count) % modulus != first) break;
      prev->run_count += count;
      prev->run_flags |= flags;
      return;
    }
  }

  mel_item *it = new_item(ITEM_RUN);
  it->joined = b.any && b.youngest_waiting;
  it->own_slot = !it->joined;
  it->kind = kind;
  it->run_flags = flags;
  it->run_first = first;
  it->run_count = count;
  it->line_tick = line_tick;
  it->final = 1;
  if (it->joined) order_runs(mel_exp.num_items - 1);
}

static int table_full(int64_t tick, int kind, int number, int64_t line_tick, int *may_refuse) {
  mel_slots b = slot_bounds(tick);
  *may_refuse = b.possible >= MEL_NUM_SLOTS;
  if (b.held < MEL_NUM_SLOTS) return 0;
  mel_exp.global_count[1]++;
  add_run(kind, RUN_FULL, number, 1, line_tick);
  return 1;
}

static void make_claim(mel_item *it, int id, int64_t start, int width) {
  mel_epoch *e = epoch_at(id);
  mel_claim *c = &it->claim[it->num_claims++];
  c->epoch = id;
  c->start = start;
  c->width = width;
  int64_t ready = start + width + e->cfg.dfe + MEL_M_IN + mel_model_margin(e);
  if (ready > it->ready_tick) it->ready_tick = ready;
}

/*
 * A request placed in tick p claims an old epoch released in tick r while
 * p <= r + 1, so 1 when the epoch takes the claim, 0 when it does not and
 * -1 when the release gap allows both
 */
static int claim_held(int id, int64_t tick) {
  const mel_epoch *e = epoch_at(id);
  if (e->first_tick > tick) return 0;
  if (gap.open && gap.old == id) return gap_held(tick - 1);
  return e->live || tick <= e->release_tick + 1;
}

static void place(mel_request *r, int64_t tick) {
  if (r->kind == KIND_VALIDATE && r->lost_only) {
    for (int i = 1; i <= r->lost; i++) m.tag_item[(r->tag - i) & 63] = 0;
    mel_exp.global_count[2] += r->lost;
    add_run(KIND_VALIDATE, RUN_LOST, (r->tag - r->lost) & 63, r->lost, r->line_tick);
    return;
  }
  int may_refuse = 0;
  if (r->kind == KIND_SLICE) {
    int number = m.slice_counter++ & 0xFFFF;
    if (table_full(tick, KIND_SLICE, number, tick, &may_refuse)) return;
    mel_epoch *e = epoch_at(r->epoch);
    mel_item *it = new_item(ITEM_EVENT);
    it->own_slot = 1;
    it->may_refuse = may_refuse;
    it->kind = KIND_SLICE;
    it->epoch_num = e->num;
    it->evt_num = number;
    it->v_ts = ts_of(r->epoch, r->slice_start);
    it->v_abs = r->slice_start;
    it->lanes_m1 = e->cfg.lanes_m1;
    it->line_tick = tick;
    make_claim(it, r->epoch, r->slice_start, r->slice_width);
    mel_exp.global_count[0]++;
    return;
  }
  int mode = r->kind == KIND_VALIDATE ? MODE_VALIDATED : MODE_SELF;
  int ids[2];
  int num = 0;
  int maybe_released = 0;
  for (int i = 0; i < 2; i++) {
    int id = m.epoch_of_idx[i];
    if (id < 0 || epoch_at(id)->cfg.mode != mode) continue;
    int held = claim_held(id, tick);
    if (!held) continue;
    if (held < 0) maybe_released = 1;
    ids[num++] = id;
  }
  int evt = r->kind == KIND_VALIDATE ? r->tag : (m.self_counter++ & 0xFFFF);
  if (r->kind == KIND_VALIDATE) m.tag_item[evt & 63] = 0;
  if (num == 0) {
    add_run(r->kind, RUN_NO_EPOCH, evt, 1, r->line_tick);
    return;
  }
  if (table_full(tick, r->kind, evt, r->line_tick, &may_refuse)) return;
  mel_item *it = new_item(ITEM_EVENT);
  if (r->kind == KIND_VALIDATE) {
    m.tag_item[evt & 63] = mel_exp.num_items;
    it->hold_end = tick + m.l2_hold;
  }
  it->own_slot = 1;
  it->may_refuse = may_refuse;
  if (maybe_released && num == 1) it->gap_placed = tick;
  it->kind = r->kind;
  it->vsrc = r->kind == KIND_VALIDATE ? r->vsrc : 0;
  it->evt_num = evt;
  it->v_abs = r->v_abs;
  it->line_tick = r->line_tick;
  if (r->kind == KIND_VALIDATE) {
    mel_epoch *cur = epoch_at(cur_epoch());
    it->epoch_num = cur->num;
    it->lanes_m1 = cur->cfg.lanes_m1;
    it->v_ts = r->v_ts;
  } else {
    it->epoch_num = r->epoch_num;
    it->lanes_m1 = r->lanes_m1;
    it->v_ts = r->v_ts;
  }

  /*
   * Every live epoch of the mode is claimed, also an old epoch whose window
   * starts after its last tick. Such a window holds no hit, and the slot
   * waits for it until it is complete or the release drops the claim.
   */
  for (int i = 0; i < num; i++) {
    mel_epoch *e = epoch_at(ids[i]);
    make_claim(it, ids[i], r->v_abs - e->cfg.latency - e->cfg.window, e->cfg.window);
  }
  if (it->hold_end > it->placed_tick && it->hold_end > it->ready_tick) it->ready_tick = it->hold_end;
  mel_exp.global_count[0]++;
}

static void decide(int64_t tick) {
  int best = -1;
  for (int i = 0; i < m.num_requests; i++) {
    mel_request *r = &m.requests[i];
    if (r->tick > tick) continue;
    if (best < 0 || r->prio < m.requests[best].prio ||
        (r->prio == m.requests[best].prio && r->seq < m.requests[best].seq))
      best = i;
  }
  if (best < 0) return;
  mel_request r = m.requests[best];
  memmove(&m.requests[best], &m.requests[best + 1], sizeof(mel_request) * (size_t)(m.num_requests - best - 1));
  m.num_requests--;
  place(&r, tick);
}

static void slice_requests(int64_t tick) {
  for (int i = 0; i < 2; i++) {
    int id = m.epoch_of_idx[i];
    mel_epoch *e = epoch_at(id);
    if (!e || !e->live || e->cfg.mode != MODE_TRIGGERLESS) continue;
    int margin = margin_of(id);
    int64_t last = e->end_tick == NEVER ? NEVER : e->end_tick - 1 + margin;
    int64_t start = e->next_slice;
    if (start > last) continue;
    int64_t end = start + e->cfg.slice_len - 1;
    if (end > last) end = last;
    if (end + e->cfg.dfe + MEL_M_IN + margin > tick) continue;
    mel_request r;
    memset(&r, 0, sizeof(r));
    r.tick = tick + 1;
    r.kind = KIND_SLICE;
    r.prio = id == cur_epoch() ? 3 : 2;
    r.epoch = id;
    r.slice_start = start;
    r.slice_width = (int)(end - start);
    add_request(&r);
    e->next_slice = end + 1;
  }
}

static int epoch_current_at(int64_t tick) {
  for (int id = mel_exp.num_epochs - 1; id > 0; id--)
    if (mel_exp.epochs[id].first_tick <= tick) return id;
  return 0;
}

/* Masks of the epoch current at the pin tick, mode, delay and hold-off of the one current three ticks later */
static void self_pulse(int64_t pin_tick) {
  int64_t tick = pin_tick + 3;
  int id = cur_epoch();
  mel_epoch *e = epoch_at(id);
  if (e->cfg.mode != MODE_SELF || pin_tick <= m.holdoff_until) return;
  const mel_epoch *at_pin = epoch_at(epoch_current_at(pin_tick));
  int or_bits = 0;
  for (int p = 0; p < m.num_prompts; p++) {
    if (m.prompt_tick[p] != pin_tick) continue;
    for (int g = 0; g < m.num_sg; g++) {
      uint32_t mask = (uint32_t)at_pin->mask[64 + g][0] | ((uint32_t)at_pin->mask[64 + g][1] << 16);
      if ((uint32_t)m.prompt_bits[p][g] & ~mask) or_bits = 1;
    }
  }
  if (!or_bits) return;
  int hold = e->cfg.self_holdoff > 1 ? e->cfg.self_holdoff : 1;
  m.holdoff_until = pin_tick + hold;
  mel_request r;
  memset(&r, 0, sizeof(r));
  r.tick = pin_tick + 5;
  r.kind = KIND_SELF;
  r.prio = 0;
  r.v_abs = pin_tick + e->cfg.self_delay;
  r.v_ts = (int)((r.v_abs - e->base) & TS_MASK);
  r.epoch_num = e->num;
  r.lanes_m1 = e->cfg.lanes_m1;
  r.line_tick = pin_tick;
  (void)tick;
  add_request(&r);
}

/* Command line */
static void frame_done(int64_t k, int frame) {
  int good = crc4(frame >> 4) == (frame & 0xF);
  if (!good) {
    mel_exp.global_count[6]++;
    if (m.open_op) mel_exp.global_count[8]++;
    m.open_op = 0;
    if (++m.crc_errors >= UNLOCK_ERRORS) {
      mel_exp.global_count[9]++;
      m.locked = 0;
      m.sync_count = 0;
      m.crc_errors = 0;
      m.next_check = k + 17;
    }
    return;
  }
  m.crc_errors = 0;
  int is_data = !(frame & 0x8000) && ((frame >> 12) & 7) == 7;
  if (m.open_op && !is_data) {
    mel_exp.global_count[8]++;
    m.open_op = 0;
  }
  if (frame & 0x8000) {
    schedule(k + DECODE_DELAY, ACT_CMD, CMD_VALIDATE, (frame >> 4) & 0x7FF, 0, k);
    return;
  }
  int op = (frame >> 12) & 7;
  int payload = (frame >> 4) & 0xFF;
  switch (op) {
    case 0:
      if (payload != IDLE_PAYLOAD) mel_exp.global_count[7]++;
      break;
    case 1:
      if (payload != SYNC_PAYLOAD) mel_exp.global_count[7]++;
      break;
    case 2: schedule(k + DECODE_DELAY, ACT_CMD, CMD_TS_RESET, 0, 0, k); break;
    case 3:
    case 4:
      m.open_op = op;
      m.open_payload = payload;
      m.open_count = 0;
      m.open_data = 0;
      break;
    case 5: schedule(k + DECODE_DELAY, ACT_CMD, CMD_READ, payload, 0, k); break;
    case 6:
      if (payload & 0xC0)
        mel_exp.global_count[7]++;
      else
        schedule(k + REJECT_APPLY, ACT_REJECT, payload & 0x3F, 0, 0, k);
      break;
    default:
      if (!m.open_op) {
        mel_exp.global_count[7]++;
        break;
      }
      m.open_data = (m.open_data << 8) | payload;
      if (++m.open_count == 2) {
        if (m.open_op == 3)
          schedule(k + DECODE_DELAY, ACT_CMD, CMD_SWITCH, m.open_data, 0, k);
        else
          schedule(k + DECODE_DELAY, ACT_CMD, CMD_WRITE, m.open_payload, m.open_data, k);
        m.open_op = 0;
      }
      break;
  }
}

static void line_bit(int64_t k, int bit) {
  m.shift = ((m.shift << 1) | (uint32_t)(bit & 1)) & 0xFFFF;
  if (k != m.next_check) return;
  int frame = (int)m.shift;
  if (!m.locked) {
    if (frame == SYNC_FRAME || frame == IDLE_FRAME) {
      m.next_check = k + 16;
      if (++m.sync_count >= LOCK_SYNCS) {
        m.locked = 1;
        m.crc_errors = 0;
        m.open_op = 0;
      }
    } else {
      m.sync_count = 0;
      m.next_check = k + 17;
    }
    return;
  }
  m.next_check = k + 16;
  frame_done(k, frame);
}

/*
 * The block may take or refuse such a request, and time_bus shows which in
 * the tick the new epoch would start. Until then the model keeps the lock
 * set and counts nothing, and then follows what the testbench saw.
 */
static void undecided(int64_t n, int64_t decide, int ts_reset) {
  m.undecided.active = 1;
  m.undecided.ts_reset = ts_reset;
  m.undecided.request = n;
  m.undecided.decide = decide;
  m.undecided.old = m.epoch_of_idx[!m.cur_idx];
  m.undecided.outcome = OUTCOME_UNSEEN;
  gap_resolve(n);
}

/* An accepted request found the old bank released, so the release is moved to the request's tick */
static void decide_request(int64_t tick) {
  int outcome = m.undecided.outcome;
  int old = m.undecided.old;
  mel_epoch *e = epoch_at(old);
  m.undecided.active = 0;
  if (outcome == OUTCOME_UNSEEN) {
    mel_exp.undecided_unseen++;
    outcome = OUTCOME_REFUSED;
  }
  if (outcome == OUTCOME_REFUSED) {
    mel_model_gap_narrow(m.undecided.request, NEVER);
    mel_exp.global_count[10]++;
    if (!e->live) m.lock = 0;
    return;
  }
  mel_model_gap_narrow(0, m.undecided.request - 1);
  if (e->live) release_epoch(old, m.undecided.request);
  e->release_tick = m.undecided.request;
  m.lock = 1;
  start_epoch(tick, m.undecided.ts_reset);
}

static void command(int64_t n, const mel_action *act) {
  int64_t k = act->line_tick;
  switch (act->a) {
    case CMD_VALIDATE: schedule(n + TIMEBASE_DELAY, ACT_VALREQ, act->b, 0, 0, k); break;
    case CMD_TS_RESET:
      if (m.lock && !m.undecided.active && gap_applies(m.epoch_of_idx[!m.cur_idx]) && gap_held(n) < 0) {
        undecided(n, n + 3, 1);
        break;
      }
      if (m.lock) {
        mel_exp.global_count[10]++;
        break;
      }
      schedule(n + 1, ACT_LOCK, 0, 0, 0, k);
      schedule(n + 3, ACT_TOGGLE, 1, 0, 0, k);
      break;
    case CMD_SWITCH: {
      int lead = (act->b - ts_of(cur_epoch(), n)) & TS_MASK;
      int lead_ok = lead >= 64 && lead <= 32767;
      if (lead_ok && m.lock && !m.undecided.active && gap_applies(m.epoch_of_idx[!m.cur_idx]) &&
          gap_held(n) < 0) {
        undecided(n, n + lead, 0);
        break;
      }
      if (m.lock || !lead_ok) {
        mel_exp.global_count[10]++;
        break;
      }
      schedule(n + 1, ACT_LOCK, 0, 0, 0, k);
      schedule(n + lead, ACT_TOGGLE, 0, 0, 0, k);
      break;
    }
    case CMD_WRITE: reg_write(n, act->b, act->c); break;
    default: reg_read(n, act->b, k); break;
  }
}

static void validate_request(int64_t n, int fields, int64_t k) {
  int vsrc = (fields >> 10) & 1;
  int phase = (fields >> 6) & 0xF;
  int tag = fields & 0x3F;
  int lost = (tag - m.expected_tag) & 63;
  m.expected_tag = (tag + 1) & 63;
  int64_t stamp = k - 15;
  int comp = vsrc ? m.comp_focal : m.comp_gamma;
  mel_request r;
  memset(&r, 0, sizeof(r));
  r.kind = KIND_VALIDATE;
  r.prio = 1;
  r.vsrc = vsrc;
  r.tag = tag;
  r.lost = lost;
  r.v_abs = stamp + phase - comp;
  r.v_ts = (int)((r.v_abs - epoch_at(cur_epoch())->base) & TS_MASK);
  r.line_tick = k;
  r.tick = n + 2;
  if (lost) {
    r.lost_only = 1;
    add_request(&r);
    r.lost_only = 0;
    r.tick = n + 3;
  }
  add_request(&r);
}

/* Second-level reject */
static int outcome_count(int allowed) { return (allowed & 1) + ((allowed >> 1) & 1) + ((allowed >> 2) & 1); }

static int outcome_counter(int outcome) {
  return outcome == REJECT_TAKEN ? 13 : outcome == REJECT_LATE ? 14 : 15;
}

/* A REJECT counts once its outcome is the only one left */
static void reject_set(int index, int allowed) {
  mel_reject *r = &mel_exp.rejects[index];
  if (outcome_count(r->allowed) == 1) mel_exp.global_count[outcome_counter(r->allowed)]--;
  r->allowed = allowed;
  if (outcome_count(allowed) == 1) mel_exp.global_count[outcome_counter(allowed)]++;
}

long long mel_model_reject_count(int outcome, int open) {
  long long count = 0;
  for (int i = 0; i < mel_exp.num_rejects; i++) {
    int allowed = mel_exp.rejects[i].allowed;
    if (open ? (allowed & outcome) && outcome_count(allowed) > 1 : allowed == outcome) count++;
  }
  return count;
}

/*
 * What a MON_DATA_LO read in cycle n sees of counter 13, 14 or 15. An
 * outcome stands in its counter from a + 3. Outcomes still open widen the
 * reply by open.
 */
static long long reject_counted(int counter, int64_t n, int *open) {
  int outcome = counter == 13 ? REJECT_TAKEN : counter == 14 ? REJECT_LATE : counter == 15 ? REJECT_UNMATCHED : 0;
  long long count = 0;
  if (open) *open = 0;
  for (int i = 0; outcome && i < mel_exp.num_rejects; i++) {
    const mel_reject *r = &mel_exp.rejects[i];
    if (r->apply + 3 > n || !(r->allowed & outcome)) continue;
    if (r->allowed == outcome)
      count++;
    else if (open)
      (*open)++;
  }
  return count;
}

/* Ready tick of a slot as the model knows it by tick a, a + 1 when it is not complete yet */
static int64_t ready_by(const mel_item *it, int64_t a) {
  if (it->type != ITEM_EVENT) return it->placed_tick + 1;
  if (it->reject_ready != NEVER) return it->reject_ready;
  if (!it->final) return slot_complete(it, a) ? a : a + 1;
  return it->ready_tick > it->placed_tick + 4 ? it->ready_tick : it->placed_tick + 4;
}

static int maybe_refused(const mel_item *it) {
  return it->type == ITEM_EVENT && (it->may_refuse || it->gap_placed > 0 || mel_check_loss_covered());
}

/*
 * The builder starts slots in order and none before it is ready, so a slot
 * cannot start before the latest ready tick of it and every older slot.
 * Slots that the block may have refused are left out.
 */
static int64_t start_bound(int index, int64_t a) {
  int64_t bound = ready_by(&mel_exp.items[index], a);
  for (int i = index - 1; i >= 0; i--) {
    const mel_item *it = &mel_exp.items[i];
    if (it->type == ITEM_REG) continue;
    if (it->received) break;
    if (!it->own_slot || maybe_refused(it)) continue;
    int64_t ready = ready_by(it, a);
    if (ready > bound) bound = ready;
  }
  return bound;
}

static void truncations(const mel_item *it, int per_source[MEL_NUM_SRC]) {
  memset(per_source, 0, sizeof(int) * MEL_NUM_SRC);
  for (int i = MEL_HIT_CAP; i < it->num_hits; i++) per_source[it->hits[i].src]++;
}

/*
 * A slot taken after it was complete may have been skipped, and then its
 * hits that no other event holds expire. The model keeps them claimed, as
 * for a drain, and counts them as slack on per-source counter 2. Its
 * truncations are open as well until the stream shows the outcome.
 */
int mel_model_claims_overlap(const mel_item *a, const mel_item *b) {
  for (int i = 0; i < a->num_claims; i++)
    for (int j = 0; j < b->num_claims; j++)
      if (a->claim[i].epoch == b->claim[j].epoch && a->claim[i].start <= b->claim[j].start + b->claim[j].width &&
          b->claim[j].start <= a->claim[i].start + a->claim[i].width)
        return 1;
  return 0;
}

int mel_model_holds_hit(const mel_item *it, const mel_hit_word *hit) {
  for (int k = 0; k < it->num_hits; k++)
    if (it->hits[k].src == hit->src && it->hits[k].word == hit->word) return 1;
  return 0;
}

static void open_slot(mel_item *it) {
  int index = (int)(it - mel_exp.items);
  int trunc[MEL_NUM_SRC];
  if (it->skip_hits || it->skipped) return;
  it->skip_hits = calloc(MEL_NUM_SRC, sizeof(int));
  if (!it->skip_hits) abort();

  /* Slots that may be skipped themselves hold nothing for certain */
  int holders[129];
  int num_holders = 0;
  for (int j = index - 64 > 0 ? index - 64 : 0; j < mel_exp.num_items && j <= index + 64; j++) {
    const mel_item *other = &mel_exp.items[j];
    if (j != index && other->type == ITEM_EVENT && other->num_hits && !other->skipped && !other->skip_hits &&
        mel_model_claims_overlap(it, other))
      holders[num_holders++] = j;
  }
  for (int h = 0; h < it->num_hits; h++) {
    int held = 0;
    for (int j = 0; j < num_holders && !held; j++) held = mel_model_holds_hit(&mel_exp.items[holders[j]], &it->hits[h]);
    if (!held) it->skip_hits[it->hits[h].src]++;
  }
  truncations(it, trunc);
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    mel_exp.skip_slack[s] += it->skip_hits[s];
    mel_exp.open_truncated[s] += trunc[s];
  }
}

static void close_slot(mel_item *it, int keep_skip, int truncated) {
  int trunc[MEL_NUM_SRC];
  if (!it->skip_hits) return;
  truncations(it, trunc);
  for (int s = 0; s < MEL_NUM_SRC; s++) {
    if (!keep_skip) mel_exp.skip_slack[s] -= it->skip_hits[s];
    mel_exp.open_truncated[s] -= trunc[s];
    if (!truncated) m.src_count[s][3] -= trunc[s];
  }
  free(it->skip_hits);
  it->skip_hits = NULL;
  it->skipped = keep_skip;
}

/*
 * Rejected before it was complete, so it is skipped and claims no hit. A
 * skip takes the slot out of the horizon, so a release gap that waited for
 * its windows may now open from a + 1, which no request decided so far has
 * crossed.
 */
static void finalize_rejected(mel_item *it, int64_t a) {
  it->reject_ready = a + 1;
  it->ready_tick = a + 1;
  it->skipped = 1;
  it->final = 1;
  if (!gap.open || gap.copied) return;
  int64_t lo = gap_low(gap.old);
  if (lo < a + 1) lo = a + 1;
  if (lo < gap.seen_lo) lo = gap.seen_lo;
  if (lo < gap.lo) gap.lo = lo;
}

static void reject_apply(int64_t a, int tag) {
  mel_exp.rejects = mel_model_grow(mel_exp.rejects, &mel_exp.cap_rejects, mel_exp.num_rejects + 1, sizeof(mel_reject));
  int index = mel_exp.num_rejects++;
  mel_reject *r = &mel_exp.rejects[index];
  memset(r, 0, sizeof(*r));
  r->apply = a;
  r->tag = tag;
  r->item = m.tag_item[tag & 63] - 1;
  if (r->item < 0) {
    reject_set(index, REJECT_UNMATCHED);
    return;
  }

  for (int i = r->item - 1; i >= 0 && !mel_exp.items[i].received; i--) {
    const mel_item *older = &mel_exp.items[i];
    if (older->type == ITEM_EVENT && older->kind == KIND_VALIDATE && older->evt_num == tag) r->two_slots = 1;
  }

  mel_item *it = &mel_exp.items[r->item];
  if (it->reject_last)
    mel_exp.rejects[it->reject_last - 1].next = index + 1;
  else
    it->reject_first = index + 1;
  it->reject_last = index + 1;
  if (it->shown == SHOWN_REFUSED) {
    reject_set(index, REJECT_UNMATCHED);
    return;
  }
  if (it->shown != SHOWN_NONE) {
    reject_set(index, REJECT_LATE);
    return;
  }

  int allowed = maybe_refused(it) ? REJECT_UNMATCHED : 0;
  if (a < start_bound(r->item, a)) {
    allowed |= REJECT_TAKEN;
    r->before_ready = 1;
    if (!it->final) finalize_rejected(it, a);
  } else {
    allowed |= REJECT_TAKEN | REJECT_LATE;
  }
  if (it->final && !it->skipped) open_slot(it);
  reject_set(index, allowed);
}

int64_t mel_model_reject_before_ready(const mel_item *it) {
  for (int i = it->reject_first; i; i = mel_exp.rejects[i - 1].next) {
    const mel_reject *r = &mel_exp.rejects[i - 1];
    if (r->before_ready && !(r->allowed & REJECT_LATE)) return r->apply;
  }
  return -1;
}

/*
 * The outcomes of a slot that arrived as a rejected run word are taken for
 * a first stretch of its REJECTs and late after it, since a slot that has
 * started stays started. A REJECT applied no more than two ticks before the
 * word arrived is late.
 */
int mel_model_reject_shown(int index, int shown, char *why, size_t size) {
  mel_item *it = &mel_exp.items[index];
  int64_t now = mel_exp.now;
  it->shown = shown;
  if (shown == SHOWN_REFUSED || shown == SHOWN_EVENT) {
    int outcome = shown == SHOWN_EVENT ? REJECT_LATE : REJECT_UNMATCHED;
    for (int i = it->reject_first; i; i = mel_exp.rejects[i - 1].next) {
      mel_reject *r = &mel_exp.rejects[i - 1];
      if (!(r->allowed & outcome) && shown == SHOWN_EVENT) {
        snprintf(why, size, "tag %d arrived as an event, but the REJECT applied at tick %lld took it before its slot could start",
                 r->tag, (long long)r->apply);
        return 1;
      }
      reject_set(i - 1, outcome);
    }
    close_slot(it, 0, 1);
    return 0;
  }

  int count = 0;
  for (int i = it->reject_first; i; i = mel_exp.rejects[i - 1].next) count++;
  int *allow = calloc((size_t)count + 1, sizeof(int));
  int *reject = calloc((size_t)count + 1, sizeof(int));
  if (!allow || !reject) abort();
  count = 0;
  for (int i = it->reject_first; i; i = mel_exp.rejects[i - 1].next) {
    const mel_reject *r = &mel_exp.rejects[i - 1];
    allow[count] = r->allowed & (REJECT_TAKEN | REJECT_LATE);
    if (!r->before_ready && r->apply + 2 >= now) allow[count] &= ~REJECT_TAKEN;
    reject[count++] = i - 1;
  }

  /* Taken for the first split REJECTs, late for the rest */
  int first_split = 0;
  int last_split = 0;
  for (int split = 1; split <= count; split++) {
    int fits = 1;
    for (int i = 0; i < count && fits; i++) fits = (allow[i] & (i < split ? REJECT_TAKEN : REJECT_LATE)) != 0;
    if (!fits) continue;
    if (!first_split) first_split = split;
    last_split = split;
  }
  if (!first_split) {
    if (count == 0)
      snprintf(why, size, "rejected run word of tag %d, but no REJECT of that tag was applied to its slot", it->evt_num);
    else
      snprintf(why, size,
               "rejected run word of tag %d at tick %lld, but its slot had started before every REJECT of it (the "
               "latest applied at tick %lld)",
               it->evt_num, (long long)now, (long long)mel_exp.rejects[reject[count - 1]].apply);
    free(allow);
    free(reject);
    return 1;
  }
  for (int i = 0; i < count; i++)
    reject_set(reject[i], i < first_split ? REJECT_TAKEN : i >= last_split ? REJECT_LATE : REJECT_TAKEN | REJECT_LATE);
  free(allow);
  free(reject);
  close_slot(it, 1, 0);
  return 0;
}

void mel_model_stand_in(int start_delay, int lag) {
  stand_in.start_delay = start_delay;
  stand_in.lag = lag;
}

/* The stand-in takes a REJECT that came before it started the slot and that the checker cannot see as late */
static int stand_in_takes(const mel_item *it) {
  for (int i = it->reject_first; i; i = mel_exp.rejects[i - 1].next) {
    const mel_reject *r = &mel_exp.rejects[i - 1];
    if (!(r->allowed & REJECT_TAKEN)) continue;
    if (r->before_ready || r->apply + 3 <= mel_exp.now + stand_in.lag) return 1;
  }
  return 0;
}

/* Tick loop */
static void run_actions(int64_t tick) {
  /*
   * A toggle and the unlock after a release go first, so a request of the
   * same tick sees the new epoch and a clear lock
   */
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < m.num_actions;) {
      mel_action act = m.actions[i];
      if (act.tick != tick || (pass == 0 && act.what != ACT_TOGGLE && act.what != ACT_UNLOCK)) {
        i++;
        continue;
      }
      m.actions[i] = m.actions[--m.num_actions];
      switch (act.what) {
        case ACT_CMD: command(tick, &act); break;
        case ACT_WRITE_APPLY: reg_write_apply(act.a, act.b); break;
        case ACT_LOCK: m.lock = 1; break;
        case ACT_UNLOCK: m.lock = 0; break;
        case ACT_VALREQ: validate_request(tick, act.a, act.line_tick); break;
        case ACT_REJECT: reject_apply(tick, act.a); break;
        case ACT_HOT_CLEAR: hot_clear_apply(&act); break;
        default: start_epoch(tick, act.a); break;
      }
      i = 0;
    }
}

static void step(int64_t tick) {
  gap_track(tick);
  gap_resolve(tick);
  int old = m.epoch_of_idx[!m.cur_idx];
  mel_epoch *o = epoch_at(old);
  if (release_due(old, tick)) {
    release_epoch(old, tick);

    /*
     * Held by a trailer, the block released well before it arrived, so the
     * lock clears at once. While a request waits for time_bus the lock
     * stays, because an accepted one holds it.
     */
    if (!m.undecided.active) {
      if (o->release_earliest < tick)
        m.lock = 0;
      else
        schedule(tick + 1, ACT_UNLOCK, 0, 0, 0, 0);
    }
  }
  if (m.undecided.active && m.undecided.decide == tick) decide_request(tick);
  run_actions(tick);

  for (int i = 0; i < m.num_hits;) {
    if (m.hits[i].tick == tick) {
      hit_arrive(tick, m.hits[i].src, m.hits[i].addr, m.hits[i].epoch_idx, m.hits[i].t, m.hits[i].tot, m.hits[i].fine);
      m.hits[i] = m.hits[--m.num_hits];
    } else {
      i++;
    }
  }
  for (int g = 0; g < m.num_sg; g++) close_clusters(g, tick);

  if (tick >= 3) self_pulse(tick - 3);
  slice_requests(tick);
  decide(tick);

  for (int i = 0; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type != ITEM_EVENT || it->final || !slot_complete(it, tick)) continue;
    if (it->ready_tick > tick) it->ready_tick = tick;
    finalize_event(it, tick);
  }
  expire_entries(tick);

  int64_t bit_index = tick - m.bits_from;
  if (bit_index >= 0 && bit_index < m.num_bits) line_bit(tick, m.bits[bit_index]);
  if ((tick & 4095) == 0) prune(tick);
}

static void advance_to(int64_t tick) {
  while (m.done < tick) {
    mel_exp.now = m.done + 1;
    step(++m.done);
  }
  int64_t keep = m.done + 1 - m.bits_from;
  if (keep > m.num_bits) keep = m.num_bits;
  if (keep > 4096) {
    memmove(m.bits, m.bits + keep, (size_t)(m.num_bits - keep));
    m.num_bits -= (int)keep;
    m.bits_from += keep;
  }
  int p = 0;
  for (int i = 0; i < m.num_prompts; i++)
    if (m.prompt_tick[i] + 8 > m.done) {
      m.prompt_tick[p] = m.prompt_tick[i];
      memcpy(m.prompt_bits[p], m.prompt_bits[i], sizeof(m.prompt_bits[i]));
      p++;
    }
  m.num_prompts = p;
}

/* DPI entry points */
void mel_model_cmd_bit(long long tick, int bit) {
  int64_t k = local_tick(tick);
  if (m.num_bits == 0) m.bits_from = k;
  int64_t index = k - m.bits_from;
  if (index < 0) return;
  m.bits = mel_model_grow(m.bits, &m.cap_bits, (int)index + 1, 1);
  while (m.num_bits <= index) m.bits[m.num_bits++] = 0;
  m.bits[index] = (int8_t)(bit & 1);
}

void mel_model_hit(long long tick, int src, int addr_or_strip, int epoch_idx, int t, int tot,
                   int fine) {
  m.hits = mel_model_grow(m.hits, &m.cap_hits, m.num_hits + 1, sizeof(*m.hits));
  m.hits[m.num_hits].tick = local_tick(tick);
  m.hits[m.num_hits].src = src;
  m.hits[m.num_hits].addr = addr_or_strip;
  m.hits[m.num_hits].epoch_idx = epoch_idx;
  m.hits[m.num_hits].t = t & TS_MASK;
  m.hits[m.num_hits].tot = tot;
  m.hits[m.num_hits].fine = fine & 0xF;
  m.num_hits++;
}

void mel_model_prompt(long long tick, int group, int bits) {
  int64_t k = local_tick(tick);
  if (group < 0 || group >= MEL_NUM_SG_MAX) return;
  int p;
  for (p = 0; p < m.num_prompts; p++)
    if (m.prompt_tick[p] == k) break;
  if (p == m.num_prompts) {
    if (p >= 64) return;
    m.num_prompts++;
    m.prompt_tick[p] = k;
    memset(m.prompt_bits[p], 0, sizeof(m.prompt_bits[p]));
  }
  m.prompt_bits[p][group] |= bits;
}

void mel_model_advance(long long tick) { advance_to(local_tick(tick)); }

long long mel_model_counter(int index) {
  if (index >= 4 * MEL_NUM_SRC) {
    int global = index - 4 * MEL_NUM_SRC;
    return global < MEL_NUM_GLOBAL ? mel_exp.global_count[global] : 0;
  }
  if (index < 0 || !src_present(index / 4)) return 0;
  return m.src_count[index / 4][index % 4];
}

/*
 * Counts that the chip may already show ahead of mel_model_counter. A strip
 * cluster counts as accepted once it is written into the buffer, and the
 * model only stores it when it closes, so a service frame taken while
 * clusters are closing may already hold them.
 */
long long mel_model_counter_ahead(int index) {
  int src = index / 4;
  if (m.undecided.active && m.undecided.outcome == OUTCOME_UNSEEN && index == 4 * MEL_NUM_SRC + 10) return 1;
  if (index == 4 * MEL_NUM_SRC + 5) return gap.num_hits;
  if (index >= 4 * MEL_NUM_SRC + 13 && index <= 4 * MEL_NUM_SRC + 15)
    return mel_model_reject_count(index == 4 * MEL_NUM_SRC + 13 ? REJECT_TAKEN : index == 4 * MEL_NUM_SRC + 14 ? REJECT_LATE : REJECT_UNMATCHED, 1);
  if (index >= 0 && index < 4 * MEL_NUM_SRC && index % 4 == 2 && src_present(src)) return mel_exp.skip_slack[src];
  if (index == 4 * MEL_NUM_SRC + 11) {
    int pending = 0;
    for (int i = 0; i < gap.num_writes; i++) pending += gap.writes[i].state == WRITE_PENDING;
    return pending;
  }
  if (index < 0 || index >= 4 * MEL_NUM_SRC || index % 4 != 0 || src < 64 || !src_present(src)) return 0;
  return m.num_clusters[src - 64];
}

/* An undecided request counts as refused here unless the outcome says otherwise */
static int expected_bus(int64_t k, int outcome) {
  int idx = m.cur_idx;
  int64_t base = epoch_at(cur_epoch())->base;
  for (int i = 0; i < m.num_actions; i++)
    if (m.actions[i].what == ACT_TOGGLE && m.actions[i].tick == k) {
      idx = !idx;
      if (m.actions[i].a) base = k;
    }
  if (m.undecided.active && m.undecided.decide == k && outcome == OUTCOME_ACCEPTED) {
    idx = !idx;
    if (m.undecided.ts_reset) base = k;
  }
  return (idx << 16) | (int)((k - base) & TS_MASK);
}

int mel_model_time_bus(long long tick) {
  int64_t k = local_tick(tick);
  advance_to(k - 1);
  return expected_bus(k, OUTCOME_REFUSED);
}

int mel_model_time_bus_if_accepted(long long tick) {
  int64_t k = local_tick(tick);
  advance_to(k - 1);
  if (!m.undecided.active || m.undecided.decide != k) return -1;
  return expected_bus(k, OUTCOME_ACCEPTED);
}

int mel_model_switch_outcome(long long tick) {
  int64_t k = local_tick(tick);
  advance_to(k - 1);
  if (!m.undecided.active || m.undecided.decide != k || m.undecided.outcome == OUTCOME_UNSEEN) return -1;
  return m.undecided.outcome == OUTCOME_ACCEPTED;
}

int mel_model_time_bus_seen(long long tick, int bus) {
  int64_t k = local_tick(tick);
  advance_to(k - 1);
  if (m.undecided.active && m.undecided.decide == k && m.undecided.outcome == OUTCOME_UNSEEN) {
    int accepted = expected_bus(k, OUTCOME_ACCEPTED);
    m.undecided.outcome = ((bus ^ accepted) >> 16) & 1 ? OUTCOME_REFUSED : OUTCOME_ACCEPTED;
  }
  return expected_bus(k, m.undecided.outcome);
}

void mel_model_finish(void) {
  m.finished = 1;
  for (int i = 0; i < mel_exp.num_items; i++) {
    mel_item *it = &mel_exp.items[i];
    if (it->type == ITEM_EVENT && !it->final) finalize_event(it, mel_exp.now);
  }
}

int mel_model_next_word(long long *word) {
  while (m.export_item < mel_exp.num_items) {
    mel_item *it = &mel_exp.items[m.export_item];
    if (!it->final) return 0;
    if (it->type == ITEM_EVENT && m.export_word == 0 && !it->start_tick) {
      int64_t ready = it->ready_tick > it->placed_tick + 4 ? it->ready_tick : it->placed_tick + 4;
      if (it->reject_ready < ready) ready = it->reject_ready;
      if (stand_in.start_delay && !m.finished && mel_exp.now < ready + stand_in.start_delay) return 0;
      it->start_tick = mel_exp.now;
      it->sent_rejected = stand_in_takes(it);
    }
    uint64_t words[600];
    int n = 1;
    if (it->sent_rejected)
      words[0] = (0x6ULL << 44) | (1ULL << 38) | ((uint64_t)it->evt_num << 16) | 1;
    else
      n = mel_model_item_words(it, words, 600);
    if (m.export_word < n && m.export_word < 600) {
      *word = (long long)words[m.export_word++];
      return 1;
    }
    m.export_item++;
    m.export_word = 0;
  }
  return 0;
}
