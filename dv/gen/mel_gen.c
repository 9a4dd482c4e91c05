/* Melodica-ROC stimulus generator */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mel_crc.h"

#define NUM_DC 64
#define NUM_SG 8
#define STRIPS 32
#define PIXELS 256
#define SYNC_FRAME 0x173D
#define IDLE_FRAME 0x0BC9
#define SLIP_IDLE_FRAMES 32
#define PREAMBLE 24
#define DFE_DEFAULT 320
#define LATENCY_DEFAULT 4095
#define WINDOW_DEFAULT 332

enum {
  REG_STATUS = 0x01,
  REG_COMP_GAMMA = 0x02,
  REG_COMP_FOCAL = 0x03,
  REG_SVC_INTERVAL = 0x04,
  REG_L2_HOLD = 0x06,
  REG_HOT_LIMIT = 0x07,
  REG_MASK_ADDR = 0x08,
  REG_MASK_DATA = 0x09,
  REG_MON_SEL = 0x0A,
  REG_MON_DATA_LO = 0x0B,
  REG_MON_DATA_HI = 0x0C,
  REG_HOT_INTERVAL = 0x0D,
  REG_LATENCY = 0x10,
  REG_WINDOW = 0x11,
  REG_MODE = 0x12,
  REG_LANES = 0x13,
  REG_DFE = 0x14,
  REG_SLICE_LEN = 0x15,
  REG_SELF_DELAY = 0x16,
  REG_SELF_HOLDOFF = 0x17,
  REG_FINE_EN = 0x20,
  REG_FINE_EN_ACTIVE = 0x28
};

static uint64_t rng_state;
static uint64_t reject_rng_state;

/*
 * Fine codes and offsets draw from generators of their own, so a profile
 * without them, and every other record of one with them, keeps the draws it
 * had before fine codes existed.
 */
static uint64_t fine_rng_state;
static uint64_t offset_rng_state;

static uint64_t xorshift(uint64_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 7;
  *state ^= *state << 17;
  return *state;
}

static uint64_t rng(void) { return xorshift(&rng_state); }

static double uniform(void) { return (double)(rng() >> 11) / 9007199254740992.0; }

static int below(int n) { return (int)(rng() % (uint64_t)n); }

static double exponential(double mean) { return -mean * log(1.0 - uniform()); }

static int frame(int upper12) { return (upper12 << 4) | crc4(upper12); }

typedef struct {
  const char *profile;
  unsigned seed;
  long ticks;
  double pixel_mhz;
  double strip_khz;
  double validate_khz;
  int latency;
  int window;
  int lanes;
  int comp_gamma;
  int comp_focal;
  double error_rate;
  int slips;
  int broken;
  int reads;
  int switches;
  int slice_len;
  int min_validations;
  int l2_hold;
  int reject_percent;
  int reject_delay_max;
  int hot_pixels;
  double hot_khz;
  int hot_limit;
  int hot_interval;
  int fine_en;
  int offset_dcs;
  int fine_switches;
  int fine_accesses;
  int dfe;
  int hot_dcs;
  long stall;
  int stall_burst;
  int loss_covered;
  int stall_spells;
} knobs_t;

/*
 * Line and front-end state. line_tick is the absolute tick of the next
 * frame, origin the absolute tick of the last reset release, ts_base the
 * tick at which the current timeline showed timestamp 0, and comp the
 * compensations in force.
 */
static long line_tick;
static long origin;
static long ts_base;
static int tag;
static int comp[2];
static long pixel_busy[NUM_DC][PIXELS];
static long strip_busy[NUM_SG][STRIPS];

static void put_frame(int value) {
  printf("F %ld %04x\n", line_tick, value & 0xFFFF);
  line_tick += 16;
}

static void idle_until(long tick) {
  while (line_tick < tick) put_frame(IDLE_FRAME);
}

static void preamble(void) {
  for (int i = 0; i < PREAMBLE; i++) put_frame(SYNC_FRAME);
}

static void reg_write(int addr, int data) {
  put_frame(frame(0x400 | addr));
  put_frame(frame(0x700 | ((data >> 8) & 0xFF)));
  put_frame(frame(0x700 | (data & 0xFF)));
  if (addr == REG_COMP_GAMMA) comp[0] = data;
  if (addr == REG_COMP_FOCAL) comp[1] = data;
}

static void reg_read(int addr) { put_frame(frame(0x500 | addr)); }

/* Line ticks of every VALIDATE frame, for placing a lane stall */
static long *validate_ticks;
static int validate_count;
static int validate_cap;

static int validate_frame(int source, int phase) {
  int value = frame(0x800 | (source << 10) | (phase << 6) | tag);
  tag = (tag + 1) & 63;
  if (validate_count == validate_cap) {
    validate_cap = validate_cap ? 2 * validate_cap : 1024;
    validate_ticks = realloc(validate_ticks, sizeof(long) * (size_t)validate_cap);
    if (!validate_ticks) abort();
  }
  validate_ticks[validate_count++] = line_tick;
  return value;
}

/* A VALIDATE whose V is the given tick after the last release. V is the stamp of bit 15 plus phase minus compensation. */
static void validate_at(int source, long v) {
  long stamp = v + comp[source] + origin;
  if (line_tick > stamp) {
    fprintf(stderr, "mel_gen: VALIDATE for V = %ld is too late\n", v);
    exit(2);
  }
  while (line_tick + 15 < stamp) put_frame(IDLE_FRAME);
  put_frame(validate_frame(source, (int)(stamp - line_tick)));
}

/* Switch at a timestamp lead ticks after the end of the command, returned as a local tick */
static long epoch_switch(long lead) {
  long x = line_tick + 48 + lead - origin;
  long stamp = x + origin - ts_base;
  put_frame(frame(0x300));
  put_frame(frame(0x700 | (int)((stamp >> 8) & 0xFF)));
  put_frame(frame(0x700 | (int)(stamp & 0xFF)));
  return x;
}

/* Timestamp reset; returns the local tick of the new timeline's first tick */
static long timestamp_reset(void) {
  long first = line_tick + 15 + 8;
  put_frame(frame(0x200));
  ts_base = first;
  return first - origin;
}

/* Particles, with every pixel and strip dead from its hit until its offer */
static int particle(long *busy, long t, int tot, int extra) {
  if (*busy >= t) return 0;
  *busy = t + tot + 2 + extra;
  return 1;
}

/* A pixel record carries its fine code only when it is not 0, and then with the extra field written out */
static void pixel(long t, int dc, int addr, int tot, int extra) {
  if (!particle(&pixel_busy[dc][addr], t, tot, extra)) return;
  int fine = (int)(xorshift(&fine_rng_state) & 0xF);
  if (fine)
    printf("P %ld %d %d %d %d %d\n", t, dc, addr, tot, extra, fine);
  else if (extra)
    printf("P %ld %d %d %d %d\n", t, dc, addr, tot, extra);
  else
    printf("P %ld %d %d %d\n", t, dc, addr, tot);
}

static void strip(long t, int group, int index, int tot, int extra) {
  if (!particle(&strip_busy[group][index], t, tot, extra)) return;
  if (extra)
    printf("S %ld %d %d %d %d\n", t, group, index, tot, extra);
  else
    printf("S %ld %d %d %d\n", t, group, index, tot);
}

/*
 * Injected hot pixels, each hit at its own Poisson rate. They draw from a
 * generator of their own, so the rest of the traffic keeps its draws, and
 * their hits are merged into the clusters in time order, so the dead time
 * of a pixel applies across both.
 */
#define MAX_HOT_PIXELS 8
#define MASK_ADDR_HOT 0x40

static uint64_t hot_rng_state;
static int hot_count;
static int hot_dc[MAX_HOT_PIXELS];
static int hot_addr[MAX_HOT_PIXELS];
static double hot_next[MAX_HOT_PIXELS];
static double hot_mean;
static long hot_restart = -1;
static long hot_period;

static double hot_exponential(double mean) {
  return -mean * log(1.0 - (double)(xorshift(&hot_rng_state) >> 11) / 9007199254740992.0);
}

static void hot_hits_until(double until) {
  for (;;) {
    int first = -1;
    for (int i = 0; i < hot_count; i++)
      if (hot_next[i] < until && (first < 0 || hot_next[i] < hot_next[first])) first = i;
    if (first < 0) return;
    pixel((long)hot_next[first], hot_dc[first], hot_addr[first], 4 + (int)(xorshift(&hot_rng_state) % 60), 0);
    hot_next[first] += hot_exponential(hot_mean);
  }
}

/* Distinct double columns among the first hot_dcs, one pixel each, hitting from the start of the traffic */
static void hot_pick(const knobs_t *k, long start) {
  hot_count = k->hot_pixels;
  hot_mean = 1.0 / (k->hot_khz * 3e-6);
  for (int i = 0; i < hot_count; i++) {
    int dc;
    int taken;
    do {
      dc = (int)(xorshift(&hot_rng_state) % (uint64_t)k->hot_dcs);
      taken = 0;
      for (int j = 0; j < i; j++) taken |= hot_dc[j] == dc;
    } while (taken);
    hot_dc[i] = dc;
    hot_addr[i] = (int)(xorshift(&hot_rng_state) % PIXELS);
    hot_next[i] = start + hot_exponential(hot_mean);
    printf("HOT %d %d 0\n", hot_dc[i], hot_addr[i]);
  }
}

/* Hot bits that the stimulus expects in one word of a double column */
static int hot_bits(int dc, int word) {
  int bits = 0;
  for (int i = 0; i < hot_count; i++)
    if (hot_dc[i] == dc && hot_addr[i] / 16 == word) bits |= 1 << (hot_addr[i] % 16);
  return bits;
}

/* MASK_ADDR on the hot bank of the word, then a MASK_DATA read with the reply the stimulus expects */
static void hot_read(int dc, int word) {
  reg_write(REG_MASK_ADDR, dc << 8 | MASK_ADDR_HOT | word);
  printf("HR %ld %04x\n", line_tick, hot_bits(dc, word));
  reg_read(REG_MASK_DATA);
}

/* Both registers before the traffic; the HOT_LIMIT write restarts the interval eight cycles after its last bit */
static void hot_setup(const knobs_t *k) {
  reg_write(REG_HOT_INTERVAL, k->hot_interval);
  reg_write(REG_HOT_LIMIT, k->hot_limit);
  hot_restart = line_tick - 1 + 5 + 3;
  hot_period = 1L << (10 + (k->hot_interval > 10 ? 10 : k->hot_interval));
  printf("# hot pixels: restart at tick %ld, interval %ld cycles, limit %d\n", hot_restart - origin, hot_period,
         k->hot_limit);
}

/* Every hot-bank word of the double columns that can hold hot pixels once the last hit is in */
static void hot_scan(const knobs_t *k) {
  idle_until(line_tick + 2000);
  for (int dc = 0; dc < k->hot_dcs; dc++)
    for (int word = 0; word < PIXELS / 16; word++) hot_read(dc, word);
}

/* Region offsets, in 1/16 tick from -128 to +127, and FINE_EN */
#define MASK_ADDR_OFFSET 0x20
#define MASK_ADDR_BANK 0x80
#define REGIONS 16
#define OFF_MARGIN 8

static int draw_offset(void) { return (int)(xorshift(&offset_rng_state) % 256) - 128; }

static void offset_write(int dc, int region, int offset) {
  reg_write(REG_MASK_ADDR, dc << 8 | MASK_ADDR_OFFSET | region);
  reg_write(REG_MASK_DATA, offset & 0xFF);
}

/* Every region of the first count double columns, six frames a region */
static void offsets_all(int count) {
  for (int dc = 0; dc < count; dc++)
    for (int region = 0; region < REGIONS; region++) offset_write(dc, region, draw_offset());
}

/* One to four regions of the first count double columns */
/*
 * These writes can land in the release gap, where only a readback tells the
 * model whether they were refused, so both banks of the region are read back
 */
static void offsets_some(int count) {
  int regions = 1 + (int)(xorshift(&offset_rng_state) % 4);
  for (int i = 0; i < regions; i++) {
    int dc = (int)(xorshift(&offset_rng_state) % (uint64_t)count);
    int region = (int)(xorshift(&offset_rng_state) % REGIONS);
    offset_write(dc, region, draw_offset());
    for (int bank = 0; bank < 2; bank++) {
      reg_write(REG_MASK_ADDR, dc << 8 | bank << 7 | MASK_ADDR_OFFSET | region);
      reg_read(REG_MASK_DATA);
    }
  }
}

/* Shadow offsets and FINE_EN ahead of the switch that makes them active; returns whether anything was written */
static int fine_setup(const knobs_t *k) {
  if (k->offset_dcs) offsets_all(k->offset_dcs);
  if (k->fine_en) reg_write(REG_FINE_EN, 1);
  return k->offset_dcs || k->fine_en;
}

/*
 * One spell in which every lane strobe stops. It draws from a generator of
 * its own, so the traffic keeps its draws. The spell starts after the
 * release of the switch before the traffic and ends well before the
 * traffic does, so later VALIDATEs still claim hits accepted in it.
 */
#define STALL_LEAD 8000
#define STALL_TAIL 20000

/* The hang watchdog's 200,000 cycles must cover the longest spell */
#define STALL_MAX ((1L << 17) + (1L << 15))

/* A switch can meet a spell in the reconfig profile, and its drain must stay far below the handover bound of 2^15 ticks */
#define STALL_SWITCH_MAX (1L << 14)

/*
 * In the plain profiles four gamma VALIDATEs, 32 ticks apart, follow the
 * start of the spell and claim a burst of hits in double columns and strip
 * groups that the 8 + 2 build keeps, up to stall_burst pixels in each
 * column. The first event fills the lanes, so the later slots wait out the
 * spell with their hits.
 */
#define STALL_CLAIMS 4
#define STALL_BURST_DCS 2
#define STALL_BURST_MOST 16
#define STALL_BURST_STRIPS 4
#define SMALL_DCS 8
#define SMALL_SGS 2

/*
 * Several spells split the traffic into equal parts. Each part gets one
 * spell, placed as a single spell is placed in the whole traffic, and the
 * burst goes with the first spell only.
 */
#define STALL_SPELLS_MOST 8

typedef struct {
  long t;
  int source;
  int index;
  int tot;
} burst_hit_t;

static uint64_t stall_rng_state;
static long stall_from = -1;
static long stall_spell_from[STALL_SPELLS_MOST];
static long stall_claim_at[STALL_CLAIMS];
static int stall_claims_sent = STALL_CLAIMS;
static burst_hit_t burst_pixels[STALL_BURST_DCS * STALL_BURST_MOST];
static burst_hit_t burst_strips[STALL_BURST_STRIPS];
static int burst_pixel_count;
static int burst_strip_count;
static int burst_pixel_next;
static int burst_strip_next;

static long stall_draw(long n) { return (long)(xorshift(&stall_rng_state) % (uint64_t)n); }

static long stall_start(const knobs_t *k, long start, long end) {
  long room = end - start - STALL_LEAD - STALL_TAIL - k->stall;
  if (room < 0) {
    fprintf(stderr, "mel_gen: a stall of %ld ticks needs %ld ticks of traffic for each spell\n", k->stall,
            k->stall + STALL_LEAD + STALL_TAIL);
    exit(2);
  }
  return start + STALL_LEAD + stall_draw(room + 1);
}

static int burst_order(const void *a, const void *b) {
  long ta = ((const burst_hit_t *)a)->t;
  long tb = ((const burst_hit_t *)b)->t;
  return (ta > tb) - (ta < tb);
}

/*
 * Frames of the claims on the line's 16-tick grid, and the burst inside
 * all four windows. The window bound allows each claim four frames of
 * delay behind other commands.
 */
static void stall_plan(const knobs_t *k, long start, long end) {
  long part = (end - start) / k->stall_spells;
  stall_from = stall_start(k, start, start + part);
  long grid = line_tick;
  for (int i = 0; i < STALL_CLAIMS; i++) {
    long at = stall_from + 48 + 32 * i;
    stall_claim_at[i] = grid + (at - grid + 15) / 16 * 16;
  }
  stall_claims_sent = 0;

  long first_v = stall_claim_at[0] - comp[0] - origin;
  long last_v = stall_claim_at[STALL_CLAIMS - 1] + 64 - comp[0] - origin;
  long hi = first_v - k->latency;
  long lo = last_v - k->latency - k->window;
  if (lo > hi) lo = hi;

  int first_dc = (int)stall_draw(SMALL_DCS - STALL_BURST_DCS + 1);
  for (int d = 0; d < STALL_BURST_DCS; d++) {
    int count = k->stall_burst / 2 + (int)stall_draw(k->stall_burst - k->stall_burst / 2 + 1);
    int base = (int)stall_draw(PIXELS);
    for (int i = 0; i < count; i++)
      burst_pixels[burst_pixel_count++] =
          (burst_hit_t){lo + stall_draw(hi - lo + 1), first_dc + d, (base + 7 * i) & 0xFF, 4 + (int)stall_draw(60)};
  }
  for (int i = 0; i < STALL_BURST_STRIPS; i++)
    burst_strips[burst_strip_count++] =
        (burst_hit_t){lo + stall_draw(hi - lo + 1), (int)stall_draw(SMALL_SGS), (int)stall_draw(STRIPS),
                      1 + (int)stall_draw(255)};
  qsort(burst_pixels, (size_t)burst_pixel_count, sizeof(burst_hit_t), burst_order);
  qsort(burst_strips, (size_t)burst_strip_count, sizeof(burst_hit_t), burst_order);
  printf("# stall burst: %d pixels and %d strips stamped %ld to %ld, claimed by VALIDATEs from tick %ld\n",
         burst_pixel_count, burst_strip_count, lo, hi, stall_claim_at[0]);

  stall_spell_from[0] = stall_from;
  for (int i = 1; i < k->stall_spells; i++)
    stall_spell_from[i] = stall_start(k, start + i * part, start + (i + 1) * part);
}

/* The reconfig profile starts each spell up to 128 ticks after the end of a VALIDATE frame, to meet an event on its way out */
static void stall_after_validate(const knobs_t *k, long start, long end) {
  long part = (end - start) / k->stall_spells;
  for (int i = 0; i < k->stall_spells; i++) {
    long from = stall_start(k, start + i * part, start + (i + 1) * part);
    long last = start + (i + 1) * part - STALL_TAIL - k->stall;
    long offset = 16 + stall_draw(128);
    for (int v = 0; v < validate_count; v++)
      if (validate_ticks[v] >= from) {
        if (validate_ticks[v] + offset <= last) from = validate_ticks[v] + offset;
        break;
      }
    stall_spell_from[i] = from;
  }
  stall_from = stall_spell_from[0];
}

static void stall_print(const knobs_t *k) {
  if (k->stall_spells == 1) {
    printf("# every lane strobe stops from tick %ld for %ld ticks\n", stall_from, k->stall);
    printf("CFG strobe_stop %ld\nCFG strobe_resume %ld\n", stall_from, stall_from + k->stall);
    return;
  }
  printf("# every lane strobe stops %d times for %ld ticks, from tick", k->stall_spells, k->stall);
  for (int i = 0; i < k->stall_spells; i++) printf(" %ld", stall_spell_from[i]);
  printf("\n");
  for (int i = 0; i < k->stall_spells; i++)
    printf("STALL %ld %ld\n", stall_spell_from[i], stall_spell_from[i] + k->stall);
}

static void burst_pixels_until(double until) {
  for (; burst_pixel_next < burst_pixel_count && burst_pixels[burst_pixel_next].t < until; burst_pixel_next++) {
    burst_hit_t *b = &burst_pixels[burst_pixel_next];
    pixel(b->t, b->source, b->index, b->tot, 0);
  }
}

static void burst_strips_until(double until) {
  for (; burst_strip_next < burst_strip_count && burst_strips[burst_strip_next].t < until; burst_strip_next++) {
    burst_hit_t *b = &burst_strips[burst_strip_next];
    strip(b->t, b->source, b->index, b->tot, 0);
  }
}

static void particles(const knobs_t *k, long start, long end) {
  double cluster_rate = k->pixel_mhz / 2.5 * 3e-3;
  for (double t = start + exponential(1.0 / cluster_rate); cluster_rate > 0 && t < end;
       t += exponential(1.0 / cluster_rate)) {
    hot_hits_until(t);
    burst_pixels_until(t);
    int dc = below(NUM_DC);
    int size = 1;
    while (uniform() > 1.0 / 2.5 && size < 12) size++;
    int base = below(PIXELS);
    for (int i = 0; i < size; i++) {
      int column = dc;
      if (i > 0 && uniform() < 0.2) column = dc + (below(2) ? 1 : -1);
      if (column < 0 || column >= NUM_DC) column = dc;
      int addr = (base + i * (below(2) ? 1 : 2)) & 0xFF;
      pixel((long)t, column, addr, 4 + below(60), 0);
    }
  }
  hot_hits_until(end);
  burst_pixels_until(end);
  double strip_rate = k->strip_khz * STRIPS * NUM_SG * 3e-6;
  for (double t = start + exponential(1.0 / strip_rate); strip_rate > 0 && t < end;
       t += exponential(1.0 / strip_rate)) {
    burst_strips_until(t);
    strip((long)t, below(NUM_SG), below(STRIPS), 1 + below(255), 0);
  }
  burst_strips_until(end);
}

/* One good frame, or a copy with one bit flipped at the error rate */
static void put_checked(int value, double rate) {
  if (rate > 0 && uniform() < rate) value ^= 1 << below(16);
  put_frame(value);
}

/*
 * The line gains or drops one bit while the host idles. The host never
 * learns of it, so it simply goes on idling until the decoder has lost lock
 * and found the frames again.
 */
static void slip(void) {
  put_frame(IDLE_FRAME);
  if (below(2)) {
    printf("B %ld %d\n", line_tick, below(2));
    line_tick++;
  } else {
    line_tick--;
  }
  for (int i = 0; i < SLIP_IDLE_FRAMES; i++) put_frame(below(2) ? SYNC_FRAME : IDLE_FRAME);
}

/*
 * A REJECT waits here until its delay has passed and then takes the next
 * frame that would otherwise be IDLE. VALIDATEs, reads and slips therefore
 * keep the ticks they have without rejects.
 */
typedef struct {
  long due;
  long validate_tick;
  int tag;
} pending_reject_t;

#define MAX_PENDING_REJECTS 1024

static pending_reject_t pending_rejects[MAX_PENDING_REJECTS];
static int pending_count;
static int validates_sent;
static int rejects_sent;
static int rejects_in_hold;

/* Rejects draw from their own generator to leave the rest of the traffic as it is without them */
static void plan_reject(const knobs_t *k, long validate_tick, int validate_tag) {
  validates_sent++;
  if (k->reject_percent <= 0) return;
  if ((int)(xorshift(&reject_rng_state) % 100) >= k->reject_percent) return;
  if (pending_count == MAX_PENDING_REJECTS) {
    fprintf(stderr, "mel_gen: more than %d REJECTs waiting\n", MAX_PENDING_REJECTS);
    exit(2);
  }
  long delay = (long)(xorshift(&reject_rng_state) % (uint64_t)(k->reject_delay_max + 1));
  pending_rejects[pending_count++] = (pending_reject_t){validate_tick + delay, validate_tick, validate_tag};
}

/* Index of the earliest REJECT due by the current frame, or -1 */
static int due_reject(void) {
  int first = -1;
  for (int i = 0; i < pending_count; i++)
    if (pending_rejects[i].due <= line_tick && (first < 0 || pending_rejects[i].due < pending_rejects[first].due))
      first = i;
  return first;
}

static void put_reject(const knobs_t *k, int index, double error_rate) {
  pending_reject_t item = pending_rejects[index];
  pending_rejects[index] = pending_rejects[--pending_count];
  rejects_sent++;
  if (line_tick - item.validate_tick < k->l2_hold) rejects_in_hold++;
  put_checked(frame(0x600 | item.tag), error_rate);
}

static void commands(const knobs_t *k, long start, long end) {
  static const int read_addrs[] = {0x00, 0x01, 0x02, 0x10, 0x11, 0x14, 0x18, 0x19, 0x1A, 0x07, 0x21};
  double rate = k->validate_khz * 3e-6;
  double next = start + exponential(1.0 / rate);
  long span = end - start;
  long read_gap = k->reads ? span / (k->reads + 1) : span;
  long slip_gap = k->slips ? span / (k->slips + 1) : span;
  long broken_gap = k->broken ? span / (k->broken + 1) : span;
  long next_read = k->reads ? start + read_gap : end;
  long next_slip = k->slips ? start + slip_gap + 137 : end;
  long next_broken = k->broken ? start + broken_gap + 61 : end;

  /*
   * One hot-bank read per injected pixel at the end of the first interval.
   * The last read reaches the configuration unit three cycles before the
   * boundary, so every pixel it shows hot was set inside that interval.
   */
  long hot_reads_at = hot_count ? hot_restart + hot_period - 23 - (4 * hot_count - 1) * 16 : end;
  while (line_tick < end) {
    if (stall_claims_sent < STALL_CLAIMS && line_tick >= stall_claim_at[stall_claims_sent]) {
      plan_reject(k, line_tick, tag);
      put_frame(validate_frame(0, 0));
      stall_claims_sent++;
      continue;
    }
    if (line_tick >= hot_reads_at) {
      if (line_tick != hot_reads_at) {
        fprintf(stderr, "mel_gen: the hot-bank reads missed tick %ld\n", hot_reads_at);
        exit(2);
      }
      for (int i = 0; i < hot_count; i++) hot_read(hot_dc[i], hot_addr[i] / 16);
      hot_reads_at = end;
      continue;
    }
    if (line_tick >= next_slip) {
      slip();
      next_slip += slip_gap;
      continue;
    }
    if (line_tick >= next_broken) {
      /* REG_WRITE cut short by the next VALIDATE, which is still carried out */
      put_frame(frame(0x400 | REG_WINDOW));
      put_frame(frame(0x700 | 0x01));
      plan_reject(k, line_tick, tag);
      put_frame(validate_frame(below(2), below(16)));
      next_broken += broken_gap;
      continue;
    }
    if (line_tick >= next_read) {
      reg_read(read_addrs[below((int)(sizeof(read_addrs) / sizeof(read_addrs[0])))]);
      next_read += read_gap;
      continue;
    }
    if (line_tick >= next) {
      plan_reject(k, line_tick, tag);
      put_checked(validate_frame(below(2), below(16)), 4 * k->error_rate);
      next += exponential(1.0 / rate);
      if (next < line_tick) next = line_tick;
      continue;
    }
    int reject = due_reject();
    if (reject >= 0)
      put_reject(k, reject, k->error_rate);
    else
      put_checked(IDLE_FRAME, k->error_rate);
  }

  /* REJECTs still waiting when the traffic ends */
  while (pending_count > 0) {
    int reject = due_reject();
    if (reject >= 0)
      put_reject(k, reject, 0.0);
    else
      put_frame(IDLE_FRAME);
  }
  if (k->reject_percent <= 0) return;
  printf("# %d REJECTs for %d VALIDATEs, %d of them less than L2_HOLD after their VALIDATE\n", rejects_sent,
         validates_sent, rejects_in_hold);

  /* On a clean line every REJECT reaches the table and counts in one of the global counters 13 to 15 */
  if (k->error_rate == 0 && k->slips == 0) printf("CFG expect_applied %d\n", rejects_sent);
}

/* Shadow writes and a switch before traffic, when a knob leaves the defaults; returns the switch tick or -1 */
static long configure(const knobs_t *k) {
  if (k->comp_gamma) reg_write(REG_COMP_GAMMA, k->comp_gamma);
  if (k->comp_focal) reg_write(REG_COMP_FOCAL, k->comp_focal);
  int fine = fine_setup(k);
  if (k->latency == LATENCY_DEFAULT && k->window == WINDOW_DEFAULT && k->lanes == 1 && !fine && k->dfe < 0) return -1;
  if (k->dfe >= 0) reg_write(REG_DFE, k->dfe);
  reg_write(REG_LATENCY, k->latency);
  reg_write(REG_WINDOW, k->window);
  reg_write(REG_LANES, k->lanes - 1);
  long x = epoch_switch(150);
  idle_until(x + 32);
  return x;
}

/* The old epoch of a switch at x is released by this tick with every setting used here */
static long released(long x) { return x + 32 + 1023 + LATENCY_DEFAULT + 1023 + 64; }

/*
 * Offset accesses once the traffic is over: one region read from both
 * banks, an offset write and read of a strip group, a write and read with
 * MASK_ADDR bits 6 and 5 both set, then FINE_EN turned off and on again by
 * two switches. An offset write right after the first switch meets the
 * lock, and the active FINE_EN is read in each epoch.
 */
static void fine_accesses(void) {
  idle_until(line_tick + 2000);
  reg_read(REG_FINE_EN_ACTIVE);
  for (int bank = 0; bank < 2; bank++) {
    reg_write(REG_MASK_ADDR, 3 << 8 | bank * MASK_ADDR_BANK | MASK_ADDR_OFFSET | 5);
    reg_read(REG_MASK_DATA);
  }
  reg_write(REG_MASK_ADDR, 64 << 8 | MASK_ADDR_OFFSET | 1);
  reg_write(REG_MASK_DATA, 0x5A);
  reg_read(REG_MASK_DATA);
  reg_write(REG_MASK_ADDR, 2 << 8 | MASK_ADDR_HOT | MASK_ADDR_OFFSET | 7);
  reg_write(REG_MASK_DATA, 0xFFFF);
  reg_read(REG_MASK_DATA);

  for (int on = 0; on < 2; on++) {
    reg_write(REG_FINE_EN, on);
    long x = epoch_switch(400);
    if (!on) offset_write(1, 4, 100);
    idle_until(released(x) + origin);
    reg_read(REG_FINE_EN_ACTIVE);
    for (int bank = 0; bank < 2; bank++) {
      reg_write(REG_MASK_ADDR, 1 << 8 | bank * MASK_ADDR_BANK | MASK_ADDR_OFFSET | 4);
      reg_read(REG_MASK_DATA);
    }
  }
}

/* Switch 100 ticks ahead and idle until the old epoch is released */
static void switch_and_release(void) {
  long x = epoch_switch(100);
  idle_until(released(x));
}

/* New latency and window, switched in and released before the case goes on */
static void timing_and_release(int latency, int window) {
  reg_write(REG_LATENCY, latency);
  reg_write(REG_WINDOW, window);
  switch_and_release();
}

/* Directed corner cases */

/* One validation with the hit at each inclusive edge, one with the next ticks outside */
static void corner_edges(void) {
  int latency = 200;
  int window = 20;
  timing_and_release(latency, window);
  long t = line_tick + 100;
  pixel(t - window - 1, 3, 10, 10, 0);
  pixel(t - window, 4, 11, 10, 0);
  pixel(t, 5, 12, 10, 0);
  pixel(t + 1, 6, 13, 10, 0);
  pixel(t + window, 7, 14, 10, 0);
  pixel(t + window + 1, 8, 15, 10, 0);
  strip(t, 2, 7, 30, 0);
  strip(t + window, 2, 9, 30, 0);
  validate_at(0, t + latency);
  validate_at(1, t + latency + window);
  idle_until(line_tick + 1200);
}

/* Gamma and focal-plane VALIDATEs in consecutive frames that land on one V */
static void corner_same_tick(void) {
  reg_write(REG_COMP_GAMMA, 40);
  reg_write(REG_COMP_FOCAL, 60);
  idle_until(line_tick + 5000);

  /* gamma at phase 5 then focal at phase 9: s + 5 - 40 = s + 16 + 9 - 60 */
  long stamp = line_tick + 16 * 250;
  long v = stamp - origin + 5 - 40;
  for (int i = 0; i < 6; i++) pixel(v - LATENCY_DEFAULT - 30 * i, 9 * i, i, 20, 0);
  strip(v - LATENCY_DEFAULT - 100, 5, 30, 40, 0);
  pixel(v - LATENCY_DEFAULT + 1, 60, 99, 20, 0);
  idle_until(stamp);
  put_frame(validate_frame(0, 5));
  put_frame(validate_frame(1, 9));
  idle_until(line_tick + 6400);
}

/* Forty hits into double column 9 inside one window, so eight are lost while the match runs */
static void corner_full_buffer(void) {
  long t = line_tick + 100;
  for (int i = 0; i < 40; i++) pixel(t + i, 9, i, 4, i);
  pixel(t + 5, 10, 5, 4, 0);
  validate_at(0, t + LATENCY_DEFAULT + 100);
  validate_at(1, t + LATENCY_DEFAULT + 120);
  idle_until(line_tick + 600);
}

/* At short latency, hits and a three-strip cluster accepted exactly D_fe after T on the window edge, and one a tick later */
static void corner_late(void) {
  int latency = 100;
  int window = 50;
  timing_and_release(latency, window);
  long t = line_tick + 100;
  pixel(t, 11, 1, 10, DFE_DEFAULT - 12);
  pixel(t, 12, 2, 10, DFE_DEFAULT - 11);
  pixel(t - window, 13, 3, 10, DFE_DEFAULT - 12);
  strip(t, 4, 20, 10, DFE_DEFAULT - 14);
  strip(t, 4, 22, 10, DFE_DEFAULT - 13);
  strip(t, 4, 21, 10, DFE_DEFAULT - 12);
  strip(t, 6, 5, 10, DFE_DEFAULT - 11);
  validate_at(0, t + latency);
  idle_until(line_tick + 1200);
}

/* Window straddling the timestamp wrap */
static void corner_wrap(void) {
  idle_until(65536 + LATENCY_DEFAULT - 150);
  long t0 = 65536 - 100;
  for (int i = 0; i < 20; i++) pixel(t0 + i * 10, i, i, 8, 0);
  strip(65535, 1, 3, 8, 0);
  strip(65536, 1, 4, 8, 0);
  validate_at(0, 65536 + LATENCY_DEFAULT + 100);
  idle_until(line_tick + 600);
}

/*
 * Reset in mid-traffic. A hit captured in reset is offered in the first
 * cycle after release, and an older hit waits through the reset and is late.
 */
static void corner_reset(void) {
  knobs_t k = {"lossfree", 0, 0, 2.0, 10.0, 100.0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 512, 0, -1, 0, -1};
  long start = line_tick;
  long reset_at = start + 12000;
  particles(&k, start, reset_at + 200);
  commands(&k, start, reset_at);
  pixel(reset_at - 300, 40, 7, 200, 150);
  int cycles = 5;
  printf("R %ld %d\n", reset_at, cycles);
  origin = reset_at + cycles + 2;
  ts_base = origin;
  line_tick = origin;
  tag = 0;
  comp[0] = 0;
  comp[1] = 0;
  pixel(origin - 2, 41, 8, 0, 0);
  strip(origin - 2, 3, 17, 0, 0);
  preamble();
  long v = LATENCY_DEFAULT + 100;
  validate_at(0, v);
  idle_until(line_tick + 40);
  particles(&k, line_tick, line_tick + 6000);
  commands(&k, line_tick, line_tick + 6000);
}

/*
 * Switch from a short-latency epoch to a shorter one while its windows are
 * open. The last old-epoch hit is stamped on X - 1 and accepted D_fe later.
 */
static void corner_switch_open(void) {
  timing_and_release(300, 100);
  reg_write(REG_LATENCY, 50);
  reg_write(REG_WINDOW, 50);
  long x = epoch_switch(600);
  pixel(x - 250, 29, 5, 10, 0);
  pixel(x - 50, 31, 6, 10, 0);
  pixel(x - 1, 30, 7, 10, DFE_DEFAULT - 12);
  strip(x - 1, 1, 12, 10, DFE_DEFAULT - 12);
  pixel(x, 32, 8, 10, 0);
  pixel(x + 260, 33, 9, 10, 0);
  strip(x + 260, 1, 14, 10, 0);
  validate_at(0, x + 100);
  validate_at(1, x + 320);
  idle_until(line_tick + 5000);
}

/* Eight strip clusters on the last tick of a window at short latency, the last accepted D_fe after T */
static void corner_strip_edge(void) {
  int latency = 60;
  timing_and_release(latency, 40);
  long t = line_tick + 100;
  for (int i = 0; i < 8; i++) strip(t, 3, 2 * i + 1, 20, DFE_DEFAULT - 22 - (7 - i));
  pixel(t, 2, 2, 20, 0);
  validate_at(0, t + latency);
  idle_until(line_tick + 1200);
}

/*
 * Both drop records of the old epoch in use in double column 20, then a
 * switch, and a new-epoch hit lost in the full buffer right after it.
 */
static void corner_loss_switch(void) {
  long a = line_tick + 100;
  for (int i = 0; i < 32; i++) pixel(a + 2 * i, 20, i, 4, 0);
  pixel(a + 70, 20, 40, 4, 0);
  pixel(a + 200, 20, 41, 4, 0);
  pixel(a + 210, 20, 42, 4, 0);
  pixel(a + 70, 21, 40, 4, 0);
  idle_until(a + 300);
  long x = epoch_switch(a + 700 - (line_tick + 48));
  pixel(x + 10, 20, 50, 4, 0);
  pixel(x + 10, 21, 50, 4, 0);
  validate_at(0, a + LATENCY_DEFAULT + 100);
  validate_at(1, x + 10 + LATENCY_DEFAULT);
  idle_until(line_tick + 600);
}

/*
 * Sixteen VALIDATEs that cannot complete fill the table. The next is
 * refused, the one after is lost to a CRC error, and the third is refused
 * carrying the lost tag, so one run covers all three.
 */
static void corner_table_full(void) {
  reg_write(REG_LATENCY, 0);
  reg_write(REG_WINDOW, 20);
  reg_write(REG_DFE, 1023);
  switch_and_release();
  idle_until(line_tick + 300);
  long first = line_tick - origin;
  for (int i = 0; i < 16; i++) pixel(first + 16 * i - 10, i, i, 10, 0);
  for (int i = 0; i < 19; i++) {
    int value = validate_frame(i & 1, 0);
    if (i == 17) value ^= 0x0004;
    put_frame(value);
  }
  idle_until(line_tick + 3000);
  put_frame(validate_frame(0, 0));
  idle_until(line_tick + 2000);
}

/*
 * Eight double columns filled with 32 hits each, then sixteen back-to-back
 * VALIDATEs that each claim all 256 on one lane. The last slot waits behind
 * the fifteen events before it, and later VALIDATEs must still be served.
 */
static void corner_long_queue(void) {
  int window = 1023;
  printf("CFG drain 60000\n");
  reg_write(REG_WINDOW, window);
  switch_and_release();
  long t = line_tick - origin + 100;
  for (int dc = 0; dc < 8; dc++)
    for (int i = 0; i < 32; i++) pixel(t + 2 * i, dc, 8 * i + dc, 4, 0);
  long first = t + 62 + LATENCY_DEFAULT + 10;
  validate_at(0, first);
  for (int i = 1; i < 16; i++) put_frame(validate_frame(0, 15));

  /* Refused or late-served VALIDATEs while the backlog drains, then fresh hits */
  for (int i = 0; i < 12; i++) {
    idle_until(line_tick + 4000);
    put_frame(validate_frame(i & 1, below(16)));
  }
  long late = line_tick - origin + 100;
  for (int i = 0; i < 6; i++) pixel(late + 7 * i, 20 + i, i, 10, 0);
  strip(late + 3, 5, 9, 40, 0);
  validate_at(0, late + LATENCY_DEFAULT + 60);
  validate_at(1, late + LATENCY_DEFAULT + 200);
  idle_until(line_tick + 2000);
}

/*
 * 280 matched hits in one window: nine double columns of 30 and five
 * clusters in each of two strip groups. Column 8 sends 15 and truncates 15,
 * and both strip groups truncate all five.
 */
static void corner_hit_cap(void) {
  long t = line_tick - origin + 100;
  for (int dc = 0; dc < 9; dc++)
    for (int i = 0; i < 30; i++) pixel(t + 2 * i, dc, 3 * i, 6, 0);
  for (int i = 0; i < 5; i++) {
    strip(t + 10, 2, 3 * i, 30, 0);
    strip(t + 12, 3, 4 * i + 1, 30, 0);
  }
  validate_at(0, t + LATENCY_DEFAULT + 100);
  validate_at(1, t + LATENCY_DEFAULT + 140);
  idle_until(line_tick + 1000);
}

/*
 * Strip clusters on both sides of a switch that lowers D_fe from 900 to
 * 320. The old-epoch cluster has the earlier T but closes about 530 ticks
 * after the new-epoch one, so the event lists it second.
 */
static void corner_strip_order(void) {
  reg_write(REG_DFE, 900);
  switch_and_release();
  reg_write(REG_DFE, DFE_DEFAULT);
  long x = epoch_switch(200);
  strip(x - 20, 4, 3, 30, 0);
  strip(x + 30, 4, 10, 30, 0);
  strip(x - 5, 6, 20, 30, 0);
  strip(x + 1, 6, 21, 30, 0);
  pixel(x - 20, 12, 7, 30, 0);
  pixel(x + 30, 12, 8, 30, 0);
  validate_at(0, x + LATENCY_DEFAULT + 100);
  idle_until(line_tick + 1500);
}

/*
 * New-epoch strips and pixels accepted on every tick around the release of
 * an old triggerless epoch, one per strip group and double column at a
 * time, so one of them meets the release cycle. All of them must be claimed.
 */
static void corner_release_race(void) {
  reg_write(REG_MODE, 1);
  reg_write(REG_SLICE_LEN, 256);
  switch_and_release();
  reg_write(REG_MODE, 0);
  long x = epoch_switch(200);
  for (int k = 0; k < 64; k++) {
    long accepted = x + 300 + k;
    strip(accepted - 12, k % NUM_SG, (k / NUM_SG) * 4, 10, 0);
    pixel(accepted - 12, k, 5, 10, 0);
  }
  validate_at(0, x + 300 + LATENCY_DEFAULT + 100);
  idle_until(line_tick + 1500);
}

/*
 * Double column 9 and strip group 5 full, then drops whose acceptance order
 * differs from their T order. A large-ToT hit is dropped after three younger
 * ones and merges into the newer record, so only a record that keeps the
 * modular minimum T overlaps the narrow window that claims it.
 */
static void corner_drop_order(void) {
  int window = 20;
  reg_write(REG_WINDOW, window);
  switch_and_release();
  long t = line_tick - origin + 100;

  /* Pixels: 32 stored, three dropped in order, then one older by ToT */
  for (int i = 0; i < 32; i++) pixel(t + 4 * i, 9, i, 4, 0);
  pixel(t + 200, 9, 40, 4, 0);
  pixel(t + 210, 9, 41, 4, 0);
  pixel(t + 220, 9, 42, 4, 0);
  pixel(t + 100, 9, 43, 250, 0);
  pixel(t + 100, 10, 43, 250, 0);

  /* Strips: eight open clusters, then the same drop pattern on the full table */
  long s = t + 400;
  for (int i = 0; i < 8; i++) strip(s + 10 + i, 5, 4 * i, 4, 0);
  strip(s + 50, 5, 1, 4, 0);
  strip(s + 60, 5, 5, 4, 0);
  strip(s + 70, 5, 9, 4, 0);
  strip(s + 5, 5, 13, 200, 0);
  strip(s + 5, 6, 13, 200, 0);

  validate_at(0, t + 110 + LATENCY_DEFAULT);
  validate_at(1, t + 220 + LATENCY_DEFAULT);
  validate_at(0, s + 12 + LATENCY_DEFAULT);
  idle_until(line_tick + 1500);
}

/*
 * Switch out of a self-validation epoch whose L + W + 8 is well below
 * D_fe + M_IN, so the D_fe wait alone holds the old bank. A hit and a strip
 * stamped on X - 1 arrive D_fe late and must still be stored as old-epoch
 * hits. A switch commanded between the two bounds must be refused, and two
 * STATUS reads show the lock on either side of the release.
 */
static void corner_self_release(void) {
  reg_write(REG_LATENCY, 100);
  reg_write(REG_WINDOW, 50);
  reg_write(REG_MODE, 2);
  reg_write(REG_SELF_DELAY, 110);
  reg_write(REG_SELF_HOLDOFF, 1023);
  switch_and_release();
  reg_write(REG_LATENCY, 60);
  reg_write(REG_WINDOW, 40);
  reg_write(REG_SELF_DELAY, 70);
  reg_write(REG_SELF_HOLDOFF, 64);
  long x = epoch_switch(400);

  /*
   * The pulse at X - 300 starts a hold-off of 1,023 ticks, so the strip on
   * X - 1 gives no pulse and nothing claims the old epoch again before its
   * release.
   */
  pixel(x - 320, 3, 20, 10, 0);
  pixel(x - 310, 4, 21, 10, 0);
  pixel(x - 300, 5, 22, 10, 0);
  strip(x - 300, 1, 10, 10, 0);
  pixel(x - 1, 30, 7, 10, DFE_DEFAULT - 12);
  strip(x - 1, 2, 12, 10, DFE_DEFAULT - 12);
  pixel(x + 20, 31, 8, 10, 0);

  idle_until(x + 200 + origin);
  epoch_switch(100);
  reg_read(REG_STATUS);
  idle_until(x + 500 + origin);
  reg_read(REG_STATUS);

  /* First pulse of the new epoch once the hold-off has run out */
  pixel(x + 880, 7, 30, 10, 0);
  pixel(x + 895, 8, 31, 10, 0);
  strip(x + 900, 2, 20, 10, 0);
  idle_until(line_tick + 1500);
}

/* Settings of one epoch as the generator tracks them */
typedef struct {
  int latency;
  int window;
  int mode;
  int lanes;
  int dfe;
  int slice_len;
  int self_delay;
  int self_holdoff;
  int fine_en;
} epoch_t;

/*
 * First tick at which the old epoch of a switch at x may be released by its
 * own bounds. A slot still on its way out can hold it longer, and the
 * requests after it then meet the release gap.
 */
static long release_after(const epoch_t *e, long x) {
  long margin = e->fine_en ? OFF_MARGIN : 0;
  long arrive = x + e->dfe + 16;
  long bound = x;
  if (e->mode == 0) bound = x + e->latency + e->window + 1055 + 9 + margin;
  if (e->mode == 2) bound = x + e->latency + e->window + 8 + 9 + margin;

  /* The last slice runs on to X - 1 + m and completes m ticks after its end */
  if (e->mode == 1) bound = arrive + 2 + 2 * margin;
  return arrive > bound ? arrive : bound;
}

/*
 * VALIDATE arrivals of the reconfiguration profile. After a switch from a
 * validated epoch, the first VALIDATE at or after claim_from must still
 * reach old-epoch time. When the next arrival would come too late, it is
 * moved to claim_from as a focal-plane VALIDATE with phase 0, whose window
 * ends 25 ticks or more before the switch, and the stream then resumes from
 * the moved arrival's old time, so the mean rate does not change.
 */
static double next_validate;
static double moved_from = -1;
static long claim_from = -1;
static long claim_until;

/* VALIDATEs and IDLE frames up to a local tick, with no VALIDATE from quiet_from to quiet_until */
static void reconfig_line(const knobs_t *k, long until, long quiet_from, long quiet_until) {
  double rate = k->validate_khz * 3e-6;
  while (line_tick - origin < until) {
    long now = line_tick - origin;
    int quiet = now >= quiet_from && now < quiet_until;
    if (claim_from >= 0 && now >= claim_from && next_validate > claim_until && moved_from < 0) {
      moved_from = next_validate;
      next_validate = now;
    }
    if (now >= next_validate && !quiet) {
      int moved = moved_from >= 0;
      put_frame(validate_frame(moved ? 1 : below(2), moved ? 0 : below(16)));
      if (claim_from >= 0 && now >= claim_from) claim_from = -1;
      next_validate = (moved ? moved_from : next_validate) + exponential(1.0 / rate);
      moved_from = -1;
      if (next_validate < now) next_validate = now;
      continue;
    }
    if (now >= next_validate) next_validate = now + exponential(1.0 / rate);
    put_frame(IDLE_FRAME);
  }
}

static void write_changed(int addr, int old, int next) {
  if (old != next) reg_write(addr, next);
}

static epoch_t pick_epoch(int index) {
  epoch_t e = {LATENCY_DEFAULT, WINDOW_DEFAULT, 0, 1, DFE_DEFAULT, 512, 4200, 64};
  int shape = below(3);
  if (index % 10 == 0) shape = 0;
  if (shape == 1) {
    e.latency = 1000 + below(3096);
    e.window = below(1024);
  } else if (shape == 2) {
    e.latency = below(401);
    e.window = below(601);
  }
  e.lanes = 1 + below(4);
  if (below(4) == 0) e.dfe = 260 + below(764);
  int draw = below(100);
  if (draw < 8) {
    e.mode = 1;
    e.lanes = 3 + below(2);
    e.slice_len = 256 + below(769);
  } else if (draw < 13) {
    e.mode = 2;
    e.latency = 1000 + below(3001);
    e.window = 50 + below(251);
    e.self_delay = e.latency + below(500);
    e.self_holdoff = 1023;
  }
  return e;
}

/*
 * Epoch switches under the full load. Every switch changes latency and
 * window, some also masks, D_fe, mode and lane count, and a few transitions
 * are timestamp resets. Each switch is commanded while VALIDATEs still claim
 * old-epoch hits, and the shadow is written from the first tick at which the
 * old epoch's own bounds allow its release, so writes, switches and
 * VALIDATEs can meet the release gap.
 */
static void profile_reconfig(const knobs_t *k) {
  reg_write(REG_COMP_GAMMA, 12);
  reg_write(REG_COMP_FOCAL, 40);
  if (k->offset_dcs) offsets_all(k->offset_dcs);
  long start = line_tick - origin + 64;
  next_validate = start;
  epoch_t current = {LATENCY_DEFAULT, WINDOW_DEFAULT, 0, 1, DFE_DEFAULT, 512, 4200, 64};
  int masked_src[2] = {-1, -1};
  int masked_word[2] = {0, 0};
  int resets = 0;
  int index = 0;
  for (int done = 0; done < k->switches; index++) {
    epoch_t next = pick_epoch(index);
    if (next.latency == current.latency) next.latency--;
    if (next.window == current.window) next.window ^= 1;

    /* With fine codes on, each epoch draws its FINE_EN and a few regions get new offsets */
    if (k->fine_en) next.fine_en = (int)(xorshift(&offset_rng_state) & 1);
    write_changed(REG_FINE_EN, current.fine_en, next.fine_en);

    /*
     * A FINE_EN write can land in the release gap, and nothing else at the
     * ports tells whether it was refused before the switch takes the shadow,
     * so its readback decides it for the model.
     */
    if (current.fine_en != next.fine_en) reg_read(REG_FINE_EN);
    if (k->offset_dcs) offsets_some(k->offset_dcs);

    write_changed(REG_LATENCY, current.latency, next.latency);
    write_changed(REG_WINDOW, current.window, next.window);
    write_changed(REG_MODE, current.mode, next.mode);
    write_changed(REG_LANES, current.lanes - 1, next.lanes - 1);
    write_changed(REG_DFE, current.dfe, next.dfe);
    write_changed(REG_SLICE_LEN, current.slice_len, next.slice_len);
    write_changed(REG_SELF_DELAY, current.self_delay, next.self_delay);
    write_changed(REG_SELF_HOLDOFF, current.self_holdoff, next.self_holdoff);

    /* New masks replace the old ones in about one switch in four */
    if (below(4) == 0) {
      for (int i = 0; i < 2; i++)
        if (masked_src[i] >= 0) {
          reg_write(REG_MASK_ADDR, masked_src[i] << 8 | masked_word[i]);
          reg_write(REG_MASK_DATA, 0);
          masked_src[i] = -1;
        }
      int count = 1 + below(2);
      for (int i = 0; i < count; i++) {
        int src = below(4) == 0 ? 64 + below(NUM_SG) : below(NUM_DC);
        masked_src[i] = src;
        masked_word[i] = src >= 64 ? below(2) : below(16);
        reg_write(REG_MASK_ADDR, src << 8 | masked_word[i]);
        reg_write(REG_MASK_DATA, (int)(rng() & 0xFFFF));
      }
    }

    long x;
    if (index % 40 == 20 && resets < 5) {
      x = timestamp_reset();
      resets++;
    } else {
      x = epoch_switch(100 + below(300));
      done++;
    }

    if (current.mode == 0) {
      claim_from = x;
      claim_until = x + current.latency + current.window - 20;
    }
    long release = release_after(&current, x);
    reconfig_line(k, release, release, release);
    current = next;
  }
  long end = line_tick - origin + 2000;
  if (k->stall) end += k->stall_spells * (STALL_LEAD + STALL_TAIL + k->stall);
  reconfig_line(k, end, end, end);
  particles(k, start, end);
  if (k->stall) {
    stall_after_validate(k, start + origin, end + origin);
    stall_print(k);
  }
}

/* Self-validation from the strip OR with one prompt bit masked */
static void profile_self(const knobs_t *k) {
  reg_write(REG_MASK_ADDR, (64 + 2) << 8);
  reg_write(REG_MASK_DATA, 0x0001);
  fine_setup(k);
  if (k->dfe >= 0) reg_write(REG_DFE, k->dfe);
  reg_write(REG_MODE, 2);
  switch_and_release();
  long start = line_tick;
  particles(k, start, start + k->ticks);
  for (long t = start + 500; t < start + k->ticks; t += 3000) strip(t, 2, 0, 30, 0);
  commands(k, start, start + k->ticks);
}

/* Service frames every 1,500 cycles at the stated load, then every counter read back once they stop */
static void profile_monitor_load(const knobs_t *k) {
  configure(k);
  reg_write(REG_SVC_INTERVAL, 1500);
  long start = line_tick + 64;
  idle_until(start);
  particles(k, start, start + k->ticks);
  commands(k, start, start + k->ticks);
  reg_write(REG_SVC_INTERVAL, 0);
  idle_until(line_tick + 8000);
  for (int source = 0; source < NUM_DC + NUM_SG; source++) {
    int number = source < NUM_DC ? source : 64 + source - NUM_DC;
    for (int counter = 0; counter < 4; counter++) {
      if (counter == 2) continue;
      reg_write(REG_MON_SEL, number << 2 | counter);
      reg_read(REG_MON_DATA_LO);
      reg_read(REG_MON_DATA_HI);
    }
  }
  for (int index = 0; index < 13; index++) {
    reg_write(REG_MON_SEL, 0x200 | index);
    reg_read(REG_MON_DATA_LO);
    reg_read(REG_MON_DATA_HI);
  }
}

/* Triggerless mode on two lanes at the stated hit load, then back to validated mode */
static void profile_triggerless(const knobs_t *k) {
  fine_setup(k);
  reg_write(REG_MODE, 1);
  reg_write(REG_SLICE_LEN, k->slice_len);
  reg_write(REG_LANES, 1);
  long x = epoch_switch(100);
  idle_until(x + origin);
  particles(k, line_tick, x + k->ticks);

  /*
   * Switches inside the traffic that flip FINE_EN and move a few offsets,
   * the middle one a timestamp reset. They are far enough apart for every
   * old epoch to be released before the next shadow write.
   */
  int fine_en = k->fine_en;
  for (int i = 1; i <= k->fine_switches; i++) {
    idle_until(x + k->ticks * i / (k->fine_switches + 1));
    fine_en ^= 1;
    reg_write(REG_FINE_EN, fine_en);
    if (k->offset_dcs) offsets_some(k->offset_dcs);
    if (i == (k->fine_switches + 1) / 2)
      timestamp_reset();
    else
      epoch_switch(200);
  }
  idle_until(x + k->ticks);
  reg_write(REG_MODE, 0);
  long y = epoch_switch(200);
  idle_until(y + 3000);
}

/* Triggerless slices, then back to validated mode so the last slice is cut short */
static void profile_slices(const knobs_t *k) {
  reg_write(REG_MODE, 1);
  reg_write(REG_SLICE_LEN, 300);
  long x = epoch_switch(100);
  long start = line_tick;
  knobs_t quiet = *k;
  quiet.validate_khz = 0;
  particles(&quiet, start, start + k->ticks);
  idle_until(released(x));
  idle_until(start + k->ticks / 2);
  reg_write(REG_MODE, 0);
  long y = epoch_switch(1000 + below(300));
  idle_until(y + 600);
  for (int i = 0; i < 4; i++) validate_at(below(2), y + LATENCY_DEFAULT + 100 + 60 * i);
  idle_until(start + k->ticks);
}

/* The load of the specification's loss and latency targets */
static void stated_load(knobs_t *k) {
  k->pixel_mhz = 20.0;
  k->strip_khz = 50.0;
  k->validate_khz = 100.0;
}

static int finish(const knobs_t *k) {
  if (k->reject_percent > 0 && validates_sent == 0) {
    fprintf(stderr, "mel_gen: profile %s sends no VALIDATE that a REJECT could follow\n", k->profile);
    return 2;
  }
  printf("END %ld\n", line_tick);
  return 0;
}

int main(int argc, char **argv) {
  knobs_t k = {"lossfree", 1, 400000, 1.0, 5.0, 10.0, LATENCY_DEFAULT, WINDOW_DEFAULT, 1, 0, 0, 0.0, 0, 0, 4, 200, 512, 0,
               -1, 0, -1, 0, 500.0, 0, 0, 0, 0, 0, 0, -1, NUM_DC, 0, STALL_BURST_MOST, 0, 1};
  int lanes_given = 0;
  for (int i = 1; i + 1 < argc; i += 2) {
    const char *key = argv[i];
    const char *value = argv[i + 1];
    if (!strcmp(key, "--profile")) k.profile = value;
    else if (!strcmp(key, "--seed")) k.seed = (unsigned)strtoul(value, NULL, 0);
    else if (!strcmp(key, "--ticks")) k.ticks = strtol(value, NULL, 0);
    else if (!strcmp(key, "--rate")) k.pixel_mhz = atof(value);
    else if (!strcmp(key, "--strip-khz")) k.strip_khz = atof(value);
    else if (!strcmp(key, "--validate-khz")) k.validate_khz = atof(value);
    else if (!strcmp(key, "--latency")) k.latency = atoi(value);
    else if (!strcmp(key, "--window")) k.window = atoi(value);
    else if (!strcmp(key, "--lanes")) {
      k.lanes = atoi(value);
      lanes_given = 1;
    } else if (!strcmp(key, "--min-validations"))
      k.min_validations = atoi(value);
    else if (!strcmp(key, "--switches")) k.switches = atoi(value);
    else if (!strcmp(key, "--slice")) k.slice_len = atoi(value);
    else if (!strcmp(key, "--l2-hold")) k.l2_hold = atoi(value);
    else if (!strcmp(key, "--reject-percent")) k.reject_percent = atoi(value);
    else if (!strcmp(key, "--reject-delay-max")) k.reject_delay_max = atoi(value);
    else if (!strcmp(key, "--hot-pixels")) k.hot_pixels = atoi(value);
    else if (!strcmp(key, "--hot-khz")) k.hot_khz = atof(value);
    else if (!strcmp(key, "--hot-limit")) k.hot_limit = atoi(value);
    else if (!strcmp(key, "--hot-interval")) k.hot_interval = atoi(value);
    else if (!strcmp(key, "--fine-en")) k.fine_en = atoi(value);
    else if (!strcmp(key, "--offset-dcs")) k.offset_dcs = atoi(value);
    else if (!strcmp(key, "--fine-switches")) k.fine_switches = atoi(value);
    else if (!strcmp(key, "--fine-accesses")) k.fine_accesses = atoi(value);
    else if (!strcmp(key, "--dfe")) k.dfe = atoi(value);
    else if (!strcmp(key, "--hot-dcs")) k.hot_dcs = atoi(value);
    else if (!strcmp(key, "--stall")) k.stall = strtol(value, NULL, 0);
    else if (!strcmp(key, "--stall-burst")) k.stall_burst = atoi(value);
    else if (!strcmp(key, "--stall-spells")) k.stall_spells = atoi(value);
    else if (!strcmp(key, "--loss-covered")) k.loss_covered = atoi(value);
    else {
      fprintf(stderr, "mel_gen: unknown option %s\n", key);
      return 2;
    }
  }
  if (k.l2_hold > 4095 || k.reject_percent < 0 || k.reject_percent > 100) {
    fprintf(stderr, "mel_gen: L2_HOLD is 0 to 4095 and the reject share 0 to 100 percent\n");
    return 2;
  }
  int plain = !strcmp(k.profile, "lossfree") || !strcmp(k.profile, "fullload") || !strcmp(k.profile, "knobs");
  if (k.hot_pixels &&
      (!plain || k.hot_pixels < 0 || k.hot_pixels > MAX_HOT_PIXELS || k.hot_khz <= 0 || k.hot_limit < 1 ||
       k.hot_limit > 15 || k.hot_interval < 0 || k.hot_interval > 15 || k.hot_pixels > k.hot_dcs ||
       k.hot_dcs > NUM_DC)) {
    fprintf(stderr, "mel_gen: hot pixels need the lossfree, fullload or knobs profile, 1 to %d pixels on as many "
                    "double columns, a rate, HOT_LIMIT 1 to 15 and HOT_INTERVAL 0 to 15\n", MAX_HOT_PIXELS);
    return 2;
  }
  int fine_profile = plain || !strcmp(k.profile, "reconfig") || !strcmp(k.profile, "triggerless") ||
                     !strcmp(k.profile, "self");
  if ((k.fine_en || k.offset_dcs || k.fine_switches || k.fine_accesses) &&
      (!fine_profile || k.fine_en < 0 || k.fine_en > 1 || k.offset_dcs < 0 || k.offset_dcs > NUM_DC ||
       k.fine_switches < 0 || (k.fine_switches && strcmp(k.profile, "triggerless")) ||
       (k.fine_accesses && !plain))) {
    fprintf(stderr, "mel_gen: fine codes need the lossfree, fullload, knobs, reconfig, triggerless or self profile, "
                    "FINE_EN 0 or 1 and 0 to %d double columns with offsets, switches in triggerless mode only "
                    "and accesses in the first three profiles only\n", NUM_DC);
    return 2;
  }
  if (k.dfe >= 0 && (k.dfe > 1023 || (!plain && strcmp(k.profile, "self")))) {
    fprintf(stderr, "mel_gen: D_fe is 0 to 1023 and needs the lossfree, fullload, knobs or self profile\n");
    return 2;
  }
  int reconfig = !strcmp(k.profile, "reconfig");
  if (k.stall && (k.stall < 0 || k.stall > (reconfig ? STALL_SWITCH_MAX : STALL_MAX) || (!plain && !reconfig))) {
    fprintf(stderr, "mel_gen: a stall needs the lossfree, fullload, knobs or reconfig profile and lasts up to %ld ticks, "
                    "%ld in the reconfig profile\n", STALL_MAX, STALL_SWITCH_MAX);
    return 2;
  }
  if (k.stall_burst < 0 || k.stall_burst > STALL_BURST_MOST || (k.stall_burst != STALL_BURST_MOST && !k.stall)) {
    fprintf(stderr, "mel_gen: --stall-burst is 0 to %d and needs --stall\n", STALL_BURST_MOST);
    return 2;
  }
  if (k.stall_spells < 1 || k.stall_spells > STALL_SPELLS_MOST || (k.stall_spells != 1 && !k.stall)) {
    fprintf(stderr, "mel_gen: --stall-spells is 1 to %d and needs --stall\n", STALL_SPELLS_MOST);
    return 2;
  }
  if (k.loss_covered && (k.loss_covered != 1 || !plain)) {
    fprintf(stderr, "mel_gen: --loss-covered is 1 and needs the lossfree, fullload or knobs profile\n");
    return 2;
  }
  if (k.reject_delay_max < 0) k.reject_delay_max = k.l2_hold > 0 ? 2 * k.l2_hold : 1024;
  rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)k.seed * 0x100000001B3ULL);
  if (!rng_state) rng_state = 1;
  reject_rng_state = 0xD1B54A32D192ED03ULL ^ ((uint64_t)k.seed * 0x9E3779B97F4A7C15ULL);
  if (!reject_rng_state) reject_rng_state = 1;
  hot_rng_state = 0x94D049BB133111EBULL ^ ((uint64_t)k.seed * 0xBF58476D1CE4E5B9ULL);
  if (!hot_rng_state) hot_rng_state = 1;
  fine_rng_state = 0xA0761D6478BD642FULL ^ ((uint64_t)k.seed * 0xE7037ED1A0B428DBULL);
  if (!fine_rng_state) fine_rng_state = 1;
  offset_rng_state = 0x8EBC6AF09C88C6E3ULL ^ ((uint64_t)k.seed * 0x589965CC75374CC3ULL);
  if (!offset_rng_state) offset_rng_state = 1;
  stall_rng_state = 0xC2B2AE3D27D4EB4FULL ^ ((uint64_t)k.seed * 0x165667B19E3779F9ULL);
  if (!stall_rng_state) stall_rng_state = 1;
  memset(pixel_busy, 0xFF, sizeof(pixel_busy));
  memset(strip_busy, 0xFF, sizeof(strip_busy));

  if (!strcmp(k.profile, "reconfig"))
    printf("# Generated by mel_gen --profile %s --seed %u --switches %d", k.profile, k.seed, k.switches);
  else if (!strcmp(k.profile, "triggerless"))
    printf("# Generated by mel_gen --profile %s --seed %u --ticks %ld --slice %d", k.profile, k.seed, k.ticks,
           k.slice_len);
  else
    printf("# Generated by mel_gen --profile %s --seed %u --ticks %ld", k.profile, k.seed, k.ticks);
  if (k.l2_hold >= 0) printf(" --l2-hold %d", k.l2_hold);
  if (k.reject_percent > 0) printf(" --reject-percent %d --reject-delay-max %d", k.reject_percent, k.reject_delay_max);
  if (k.hot_pixels)
    printf(" --hot-pixels %d --hot-khz %g --hot-limit %d --hot-interval %d", k.hot_pixels, k.hot_khz, k.hot_limit,
           k.hot_interval);
  if (k.fine_en) printf(" --fine-en %d", k.fine_en);
  if (k.offset_dcs) printf(" --offset-dcs %d", k.offset_dcs);
  if (k.fine_switches) printf(" --fine-switches %d", k.fine_switches);
  if (k.fine_accesses) printf(" --fine-accesses %d", k.fine_accesses);
  if (k.hot_dcs != NUM_DC) printf(" --hot-dcs %d", k.hot_dcs);
  if (k.dfe >= 0) printf(" --dfe %d", k.dfe);
  if (k.stall) printf(" --stall %ld", k.stall);
  if (k.stall_burst != STALL_BURST_MOST) printf(" --stall-burst %d", k.stall_burst);
  if (k.stall_spells != 1) printf(" --stall-spells %d", k.stall_spells);
  if (k.loss_covered) printf(" --loss-covered %d", k.loss_covered);
  printf("\n");
  if (!strcmp(k.profile, "fullload")) {
    stated_load(&k);
    if (!lanes_given) k.lanes = 2;
    printf("CFG exact 0\n");

    /*
     * Loss below 0.2% at this load, and the latency target on two lanes (2 us
     * is 666.7 cycles). The target holds with L2_HOLD and HOT_LIMIT at 0, so
     * a run with the hold or hot pixels on only reports its latency. Both
     * targets assume a strobe every 16 cycles, so a run with a stall only
     * reports them.
     */
    if (!k.stall) printf("CFG loss_limit_ppm 2000\n");
    if (k.lanes == 2 && k.l2_hold <= 0 && !k.hot_pixels && !k.stall) printf("CFG latency_limit 667\n");
  } else if (!strcmp(k.profile, "cmderr")) {
    k.error_rate = 0.02;
    k.slips = 2;
    k.broken = 4;
    k.validate_khz = 60.0;
  } else if (!strcmp(k.profile, "reconfig")) {
    stated_load(&k);

    /* Loss across the switches stays below the steady-state 0.2% */
    printf("CFG exact 0\n");
    if (!k.stall) printf("CFG loss_limit_ppm 2000\n");
  } else if (!strcmp(k.profile, "monitor_load")) {
    stated_load(&k);
    k.lanes = 2;
    printf("CFG exact 0\nCFG reg_track 1\n");
  } else if (!strcmp(k.profile, "triggerless")) {
    stated_load(&k);
    k.validate_khz = 0;

    /* Word for word, and a run record or a loss word fails: no busy slice and every hit streamed */
    printf("CFG exact 2\n");
  } else if (!strcmp(k.profile, "self")) {
    k.validate_khz = 0;
    k.strip_khz = 2.0;
    k.reads = 0;
  }
  if (k.loss_covered && strcmp(k.profile, "fullload")) printf("CFG exact 0\n");
  printf("CFG drain 20000\n");
  if (k.min_validations) printf("CFG min_validations %d\n", k.min_validations);

  preamble();
  if (k.l2_hold >= 0) reg_write(REG_L2_HOLD, k.l2_hold);
  static const struct {
    const char *name;
    void (*run)(void);
  } corners[] = {
      {"corner_edges", corner_edges},
      {"corner_same_tick", corner_same_tick},
      {"corner_full_buffer", corner_full_buffer},
      {"corner_late", corner_late},
      {"corner_wrap", corner_wrap},
      {"corner_reset", corner_reset},
      {"corner_switch_open", corner_switch_open},
      {"corner_strip_edge", corner_strip_edge},
      {"corner_loss_switch", corner_loss_switch},
      {"corner_table_full", corner_table_full},
      {"corner_long_queue", corner_long_queue},
      {"corner_hit_cap", corner_hit_cap},
      {"corner_strip_order", corner_strip_order},
      {"corner_release_race", corner_release_race},
      {"corner_drop_order", corner_drop_order},
      {"corner_self_release", corner_self_release},
  };
  for (size_t i = 0; i < sizeof(corners) / sizeof(corners[0]); i++) {
    if (strcmp(k.profile, corners[i].name)) continue;
    corners[i].run();
    return finish(&k);
  }
  if (!strcmp(k.profile, "self")) {
    profile_self(&k);
  } else if (!strcmp(k.profile, "reconfig")) {
    profile_reconfig(&k);
  } else if (!strcmp(k.profile, "slices")) {
    profile_slices(&k);
  } else if (!strcmp(k.profile, "monitor_load")) {
    profile_monitor_load(&k);
  } else if (!strcmp(k.profile, "triggerless")) {
    profile_triggerless(&k);
  } else if (!strcmp(k.profile, "lossfree") || !strcmp(k.profile, "fullload") || !strcmp(k.profile, "cmderr") ||
             !strcmp(k.profile, "knobs")) {
    configure(&k);
    if (k.hot_pixels) hot_setup(&k);
    long start = line_tick + 64;
    idle_until(start);
    if (k.hot_pixels) {
      if (hot_restart + hot_period >= start + k.ticks) {
        fprintf(stderr, "mel_gen: the first hot-pixel interval ends after the traffic\n");
        return 2;
      }
      hot_pick(&k, start);
    }
    if (k.stall) stall_plan(&k, start, start + k.ticks);
    particles(&k, start, start + k.ticks);
    commands(&k, start, start + k.ticks);
    if (k.stall) stall_print(&k);
    if (k.hot_pixels) hot_scan(&k);
    if (k.fine_accesses) fine_accesses();
  } else {
    fprintf(stderr, "mel_gen: unknown profile %s\n", k.profile);
    return 2;
  }
  return finish(&k);
}
