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
