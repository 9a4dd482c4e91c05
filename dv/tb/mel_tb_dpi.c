/* Testbench queries of the reference model's state */
#include "mel_model_int.h"

int mel_tb_epoch_lanes(int epoch_num) {
  const mel_epoch *epoch = mel_model_epoch_by_num(epoch_num);
  return epoch ? epoch->cfg.lanes_m1 + 1 : -1;
}

/* Tick at which the model placed the latest slice with this header, or -1 */
long long mel_tb_slice_placed(int epoch_num, int v_ts) {
  for (int i = mel_exp.num_items - 1; i >= 0; i--) {
    const mel_item *item = &mel_exp.items[i];
    if (item->type == ITEM_EVENT && item->kind == KIND_SLICE && item->epoch_num == (epoch_num & 0xFF) &&
        item->v_ts == (v_ts & 0xFFFF))
      return item->line_tick;
  }
  return -1;
}

static const mel_item *last_event(void) {
  int index = mel_check_last_event_item();
  if (index < 0 || index >= mel_exp.num_items || mel_exp.items[index].type != ITEM_EVENT) return 0;
  return &mel_exp.items[index];
}

/*
 * Windows of the event that the checker matched last, as the model placed
 * them. Bit 0: a window straddles the timestamp wrap of its epoch. Bit 1: an
 * expected hit lies on the first tick of a window, bit 2: on its last tick.
 * Bit 3: the validation has the same V as the event before it. Bits 5:4
 * give the number of epochs claimed.
 */
int mel_tb_event_windows(void) {
  static int64_t previous_v = -1;
  static int previous_item = -1;
  const mel_item *it = last_event();
  int flags = 0;
  if (!it) return 0;
  for (int c = 0; c < it->num_claims; c++) {
    const mel_claim *claim = &it->claim[c];
    const mel_epoch *e = &mel_exp.epochs[claim->epoch];
    int first = (int)((claim->start - e->base) & 0xFFFF);
    int last = (int)((claim->start + claim->width - e->base) & 0xFFFF);
    if (first + claim->width > 0xFFFF) flags |= 1;
    for (int i = 0; i < it->num_hits; i++) {
      uint64_t w = it->hits[i].word;
      int strip = ((w >> 44) & 0xF) == 3;
      int idx = (int)((w >> (strip ? 26 : 28)) & 1);
      int t = (int)(w & 0xFFFF);
      if (idx != e->idx) continue;
      if (t == first) flags |= 2;
      if (t == last) flags |= 4;
    }
  }
  int index = (int)(it - mel_exp.items);
  if (it->kind == KIND_VALIDATE && previous_item >= 0 && index > previous_item && it->v_abs == previous_v) flags |= 8;
  if (it->kind == KIND_VALIDATE) {
    previous_v = it->v_abs;
    previous_item = index;
  }
  flags |= (it->num_claims & 3) << 4;
  return flags;
}

/*
 * REJECT cases as the checker has resolved them so far. Bits 0 to 2: a
 * REJECT taken, late, unmatched. Bit 3: one applied before its slot could
 * start, bit 4: one applied later and taken, bit 5: one applied later and
 * late. Bit 6: a rejected run word followed by its slot's own run words.
 * Bit 7: a REJECT whose tag an older waiting slot also held.
 */
int mel_tb_reject_cases(void) {
  int cases = 0;
  for (int i = 0; i < mel_exp.num_rejects; i++) {
    const mel_reject *r = &mel_exp.rejects[i];
    if (r->allowed == REJECT_TAKEN) cases |= 1 | (r->before_ready ? 8 : 16);
    if (r->allowed == REJECT_LATE) cases |= 2 | 32;
    if (r->allowed == REJECT_UNMATCHED) cases |= 4;
    if (r->two_slots) cases |= 128;
  }
  for (int i = 0; i + 1 < mel_exp.num_items; i++) {
    if (mel_exp.items[i].shown != SHOWN_REJECTED) continue;
    int next = i + 1;
    while (next < mel_exp.num_items && mel_exp.items[next].type == ITEM_REG) next++;
    if (next < mel_exp.num_items && mel_exp.items[next].type == ITEM_RUN && mel_exp.items[next].joined &&
        mel_exp.items[next].received)
      cases |= 64;
  }
  return cases;
}

/* Hot-pixel cases since the last reset, bits as in mel_model_hot_cases */
int mel_tb_hot_cases(void) { return mel_model_hot_cases(); }

/*
 * Hot pixels as the model has them after the last tick it stepped. Pixel
 * index i of mel_tb_hot_pixel counts the hot pixels in source order and
 * returns 256 * source + pixel, or -1 past the last one. The set tick is
 * the acceptance tick of the hit that made the pixel hot, counted from the
 * last reset release, or -1 when the pixel is not hot.
 */
int mel_tb_hot_word(int src, int word) { return mel_model_hot_word(src, word); }

long long mel_tb_hot_since(int src, int addr) { return mel_model_hot_since(src, addr); }

int mel_tb_hot_pixel(int index) {
  int seen = 0;
  for (int position = 0; mel_model_source_at(position) >= 0; position++) {
    int src = mel_model_source_at(position);
    for (int word = 0; src < 64 && word < 16; word++) {
      int bits = mel_model_hot_word(src, word);
      for (int b = 0; b < 16; b++) {
        if (!((bits >> b) & 1)) continue;
        if (seen++ == index) return 256 * src + 16 * word + b;
      }
    }
  }
  return -1;
}

int mel_tb_hot_pixels(void) {
  int count = 0;
  for (int position = 0; mel_model_source_at(position) >= 0; position++)
    for (int word = 0; mel_model_source_at(position) < 64 && word < 16; word++)
      count += __builtin_popcount((unsigned)mel_model_hot_word(mel_model_source_at(position), word));
  return count;
}
